rtl/dll/cs_dll_lcrc.v
rtl/ing/cs_ing_rx.v
rtl/ing/cs_ing_parse.v
rtl/ing/cs_ing_route.v
rtl/ing/cs_ing_cell.v
rtl/ing/cs_ing_park.v
rtl/ing/cs_ing_link.v
rtl/ing/cs_ing.v
