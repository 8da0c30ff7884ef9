rtl/common/cs_ram_1r1w.v
rtl/common/cs_secded64_enc.v
rtl/common/cs_secded64_dec.v
rtl/ort/cs_ort_lowest.v
rtl/ort/cs_ort_free.v
rtl/ort/cs_ort_walk.v
rtl/ort/cs_ort_quar.v
rtl/ort/cs_ort_tbl.v
rtl/ort/cs_ort_ord.v
rtl/ort/cs_ort.v
