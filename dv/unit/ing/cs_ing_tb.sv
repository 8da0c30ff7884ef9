module cs_ing_tb;

  reg clk;

  `define ING_INSTANCE(P, PORT_NUM, W, CW, NW) \
  reg  P``_rst_n; \
  reg  P``_dll_ing_valid; \
  reg  P``_dll_ing_sop; \
  reg  P``_dll_ing_eop; \
  reg  [(W)*32-1:0] P``_dll_ing_data; \
  reg  [(CW)-1:0] P``_dll_ing_cnt; \
  reg  P``_dll_ing_bad; \
  wire P``_ing_dll_ready; \
  reg  [8-1:0] P``_dll_ing_dl_up; \
  wire [(NW)-1:0] P``_ing_sb_wr_req; \
  wire [(NW)*2-1:0] P``_ing_sb_wr_cls; \
  wire [(NW)*32-1:0] P``_ing_sb_wr_excl; \
  reg  [(NW)-1:0] P``_sb_ing_wr_gnt; \
  reg  [(NW)*12-1:0] P``_sb_ing_wr_cell; \
  wire [(NW)*512-1:0] P``_ing_sb_wr_data; \
  wire [(NW)*16-1:0] P``_ing_sb_wr_par; \
  reg  P``_voq_ing_link_ready; \
  reg  [7:0] P``_voq_ing_link_idx; \
  wire P``_ing_voq_link_valid; \
  wire [319:0] P``_ing_voq_link_desc; \
  wire [8+2-1:0] P``_ing_voq_link_tmask; \
  wire P``_ing_voq_close_valid; \
  wire [7:0] P``_ing_voq_close_idx; \
  wire [95:0] P``_ing_voq_close_cells; \
  wire [3:0] P``_ing_voq_close_ncell; \
  wire P``_ing_voq_close_bad; \
  wire [31:0] P``_ing_voq_close_digest; \
  wire P``_ing_voq_drop_valid; \
  reg  P``_voq_ing_drop_ready; \
  wire [95:0] P``_ing_voq_drop_cells; \
  wire [3:0] P``_ing_voq_drop_ncell; \
  wire [1:0] P``_ing_voq_drop_cls; \
  wire [26:0] P``_ing_ct; \
  wire P``_ing_ort_lk_valid; \
  wire [95:0] P``_ing_ort_lk_hdr; \
  wire [3:0] P``_ing_ort_lk_tbl; \
  wire P``_ing_ort_lk_upalso; \
  wire P``_ing_ort_lk_retry; \
  wire P``_ing_ort_lk_final; \
  wire P``_ing_ort_park_room; \
  reg  P``_ort_ing_lk_park; \
  reg  P``_ort_ing_lk_path; \
  reg  P``_ort_ing_lk_moved; \
  reg  [1:0] P``_ort_ing_reuse_valid; \
  reg  [51:0] P``_ort_ing_reuse_key; \
  reg  P``_fo_ing_discard; \
  reg  [1:0] P``_fo_ing_park_discard; \
  wire [1:0] P``_ing_fo_park_path; \
  wire P``_ing_idle; \
  reg  P``_ort_ing_lk_done; \
  reg  P``_ort_ing_lk_hit; \
  reg  P``_ort_ing_lk_wait; \
  reg  [3:0] P``_ort_ing_lk_tbl; \
  reg  [9:0] P``_ort_ing_lk_idx; \
  reg  P``_ort_ing_lk_last; \
  reg  P``_ort_ing_cl_void; \
  wire P``_ing_ort_cl_valid; \
  wire [3:0] P``_ing_ort_cl_tbl; \
  wire [9:0] P``_ing_ort_cl_idx; \
  wire P``_ing_ort_cl_good; \
  reg  P``_cont_ing_inj_valid; \
  reg  [95:0] P``_cont_ing_inj_hdr; \
  reg  P``_cont_ing_inj_track; \
  wire P``_ing_cont_inj_ready; \
  reg  [8-1:0] P``_cont_contained; \
  reg  [8-1:0] P``_cfg_slot_ca; \
  reg  P``_cfg_ing_valid; \
  reg  [127:0] P``_cfg_ing_hdr; \
  reg  [31:0] P``_cfg_ing_data; \
  reg  P``_cfg_ing_hasdata; \
  wire P``_ing_cfg_ready; \
  reg  [(1+8)*200-1:0] P``_cfg_br; \
  reg  P``_cfg_ct_en; \
  reg  P``_cred_ing_lim_valid; \
  reg  [3*8-1:0] P``_cred_ing_lim_hdr; \
  reg  [3*12-1:0] P``_cred_ing_lim_data; \
  reg  [2:0] P``_cred_ing_inf_hdr; \
  reg  [2:0] P``_cred_ing_inf_data; \
  reg  P``_cred_ing_rx_clr; \
  wire P``_ing_cred_rx_valid; \
  wire [1:0] P``_ing_cred_rx_cls; \
  wire [5:0] P``_ing_cred_rx_data; \
  wire P``_ing_cred_ret_valid; \
  wire [1:0] P``_ing_cred_ret_cls; \
  wire [11:0] P``_ing_cred_ret_data; \
  wire P``_ing_cred_ret_held; \
  wire [63:0] P``_ing_err_evt; \
  wire P``_ing_err_hlog_valid; \
  wire [127:0] P``_ing_err_hlog; \
  wire P``_ing_err_msg_valid; \
  wire [7:0] P``_ing_err_msg_code; \
  wire [3:0] P``_ing_err_msg_fn; \
  wire P``_ing_err_msg_fwd; \
  cs_ing #( \
      .NUM_SLOTS(8), \
      .PORT(PORT_NUM) \
  ) u_``P ( \
      .clk(clk), \
      .rst_n(P``_rst_n), \
      .dll_ing_valid(P``_dll_ing_valid), \
      .dll_ing_sop(P``_dll_ing_sop), \
      .dll_ing_eop(P``_dll_ing_eop), \
      .dll_ing_data(P``_dll_ing_data), \
      .dll_ing_cnt(P``_dll_ing_cnt), \
      .dll_ing_bad(P``_dll_ing_bad), \
      .ing_dll_ready(P``_ing_dll_ready), \
      .dll_ing_dl_up(P``_dll_ing_dl_up), \
      .ing_sb_wr_req(P``_ing_sb_wr_req), \
      .ing_sb_wr_cls(P``_ing_sb_wr_cls), \
      .ing_sb_wr_excl(P``_ing_sb_wr_excl), \
      .sb_ing_wr_gnt(P``_sb_ing_wr_gnt), \
      .sb_ing_wr_cell(P``_sb_ing_wr_cell), \
      .ing_sb_wr_data(P``_ing_sb_wr_data), \
      .ing_sb_wr_par(P``_ing_sb_wr_par), \
      .voq_ing_link_ready(P``_voq_ing_link_ready), \
      .voq_ing_link_idx(P``_voq_ing_link_idx), \
      .ing_voq_link_valid(P``_ing_voq_link_valid), \
      .ing_voq_link_desc(P``_ing_voq_link_desc), \
      .ing_voq_link_tmask(P``_ing_voq_link_tmask), \
      .ing_voq_close_valid(P``_ing_voq_close_valid), \
      .ing_voq_close_idx(P``_ing_voq_close_idx), \
      .ing_voq_close_cells(P``_ing_voq_close_cells), \
      .ing_voq_close_ncell(P``_ing_voq_close_ncell), \
      .ing_voq_close_bad(P``_ing_voq_close_bad), \
      .ing_voq_close_digest(P``_ing_voq_close_digest), \
      .ing_voq_drop_valid(P``_ing_voq_drop_valid), \
      .voq_ing_drop_ready(P``_voq_ing_drop_ready), \
      .ing_voq_drop_cells(P``_ing_voq_drop_cells), \
      .ing_voq_drop_ncell(P``_ing_voq_drop_ncell), \
      .ing_voq_drop_cls(P``_ing_voq_drop_cls), \
      .ing_ct(P``_ing_ct), \
      .ing_ort_lk_valid(P``_ing_ort_lk_valid), \
      .ing_ort_lk_hdr(P``_ing_ort_lk_hdr), \
      .ing_ort_lk_tbl(P``_ing_ort_lk_tbl), \
      .ing_ort_lk_upalso(P``_ing_ort_lk_upalso), \
      .ing_ort_lk_retry(P``_ing_ort_lk_retry), \
      .ing_ort_lk_final(P``_ing_ort_lk_final), \
      .ing_ort_park_room(P``_ing_ort_park_room), \
      .ort_ing_lk_park(P``_ort_ing_lk_park), \
      .ort_ing_lk_path(P``_ort_ing_lk_path), \
      .ort_ing_lk_moved(P``_ort_ing_lk_moved), \
      .ort_ing_reuse_valid(P``_ort_ing_reuse_valid), \
      .ort_ing_reuse_key(P``_ort_ing_reuse_key), \
      .ort_ing_lk_done(P``_ort_ing_lk_done), \
      .ort_ing_lk_hit(P``_ort_ing_lk_hit), \
      .ort_ing_lk_wait(P``_ort_ing_lk_wait), \
      .ort_ing_lk_tbl(P``_ort_ing_lk_tbl), \
      .ort_ing_lk_idx(P``_ort_ing_lk_idx), \
      .ort_ing_lk_last(P``_ort_ing_lk_last), \
      .ort_ing_cl_void(P``_ort_ing_cl_void), \
      .ing_ort_cl_valid(P``_ing_ort_cl_valid), \
      .ing_ort_cl_tbl(P``_ing_ort_cl_tbl), \
      .ing_ort_cl_idx(P``_ing_ort_cl_idx), \
      .ing_ort_cl_good(P``_ing_ort_cl_good), \
      .cont_ing_inj_valid(P``_cont_ing_inj_valid), \
      .cont_ing_inj_hdr(P``_cont_ing_inj_hdr), \
      .cont_ing_inj_track(P``_cont_ing_inj_track), \
      .ing_cont_inj_ready(P``_ing_cont_inj_ready), \
      .cont_contained(P``_cont_contained), \
      .cfg_slot_ca(P``_cfg_slot_ca), \
      .cfg_ing_valid(P``_cfg_ing_valid), \
      .cfg_ing_hdr(P``_cfg_ing_hdr), \
      .cfg_ing_data(P``_cfg_ing_data), \
      .cfg_ing_hasdata(P``_cfg_ing_hasdata), \
      .ing_cfg_ready(P``_ing_cfg_ready), \
      .cfg_br(P``_cfg_br), \
      .cfg_ct_en(P``_cfg_ct_en), \
      .fo_ing_discard(P``_fo_ing_discard), \
      .fo_ing_park_discard(P``_fo_ing_park_discard), \
      .ing_fo_park_path(P``_ing_fo_park_path), \
      .cred_ing_lim_valid(P``_cred_ing_lim_valid), \
      .cred_ing_lim_hdr(P``_cred_ing_lim_hdr), \
      .cred_ing_lim_data(P``_cred_ing_lim_data), \
      .cred_ing_inf_hdr(P``_cred_ing_inf_hdr), \
      .cred_ing_inf_data(P``_cred_ing_inf_data), \
      .cred_ing_rx_clr(P``_cred_ing_rx_clr), \
      .ing_cred_rx_valid(P``_ing_cred_rx_valid), \
      .ing_cred_rx_cls(P``_ing_cred_rx_cls), \
      .ing_cred_rx_data(P``_ing_cred_rx_data), \
      .ing_cred_ret_valid(P``_ing_cred_ret_valid), \
      .ing_cred_ret_cls(P``_ing_cred_ret_cls), \
      .ing_cred_ret_data(P``_ing_cred_ret_data), \
      .ing_cred_ret_held(P``_ing_cred_ret_held), \
      .ing_err_evt(P``_ing_err_evt), \
      .ing_err_hlog_valid(P``_ing_err_hlog_valid), \
      .ing_err_hlog(P``_ing_err_hlog), \
      .ing_err_msg_valid(P``_ing_err_msg_valid), \
      .ing_err_msg_code(P``_ing_err_msg_code), \
      .ing_err_msg_fn(P``_ing_err_msg_fn), \
      .ing_err_msg_fwd(P``_ing_err_msg_fwd), \
      .ing_idle(P``_ing_idle) \
  );

  `ING_INSTANCE(up, 0, 32, 6, 2)
  `ING_INSTANCE(ds, 2, 16, 5, 1)
  `ING_INSTANCE(mgmt, 10, 16, 5, 1)

endmodule
