module cs_ing #(
    parameter integer NUM_SLOTS = 8,
    parameter integer PORT = 2,
    parameter integer W = (PORT < 2) ? 32 : 16,
    parameter integer CW = (PORT < 2) ? 6 : 5,
    parameter integer NW = W / 16
) (
    clk,
    rst_n,
    dll_ing_valid,
    dll_ing_sop,
    dll_ing_eop,
    dll_ing_data,
    dll_ing_cnt,
    dll_ing_bad,
    ing_dll_ready,
    dll_ing_dl_up,
    ing_sb_wr_req,
    ing_sb_wr_cls,
    ing_sb_wr_excl,
    sb_ing_wr_gnt,
    sb_ing_wr_cell,
    ing_sb_wr_data,
    ing_sb_wr_par,
    voq_ing_link_ready,
    voq_ing_link_idx,
    ing_voq_link_valid,
    ing_voq_link_desc,
    ing_voq_link_tmask,
    ing_voq_close_valid,
    ing_voq_close_idx,
    ing_voq_close_cells,
    ing_voq_close_ncell,
    ing_voq_close_bad,
    ing_voq_close_digest,
    ing_voq_drop_valid,
    voq_ing_drop_ready,
    ing_voq_drop_cells,
    ing_voq_drop_ncell,
    ing_voq_drop_cls,
    ing_ct,
    ing_ort_lk_valid,
    ing_ort_lk_hdr,
    ing_ort_lk_tbl,
    ing_ort_lk_upalso,
    ing_ort_lk_retry,
    ing_ort_lk_final,
    ing_ort_park_room,
    ort_ing_lk_done,
    ort_ing_lk_hit,
    ort_ing_lk_wait,
    ort_ing_lk_park,
    ort_ing_lk_path,
    ort_ing_lk_moved,
    ort_ing_lk_tbl,
    ort_ing_lk_idx,
    ort_ing_lk_last,
    ort_ing_cl_void,
    ort_ing_reuse_valid,
    ort_ing_reuse_key,
    ing_ort_cl_valid,
    ing_ort_cl_tbl,
    ing_ort_cl_idx,
    ing_ort_cl_good,
    ing_ort_ln_valid,
    cont_ing_inj_valid,
    cont_ing_inj_hdr,
    cont_ing_inj_track,
    ing_cont_inj_ready,
    cont_contained,
    cfg_slot_ca,
    cfg_ing_valid,
    cfg_ing_hdr,
    cfg_ing_data,
    cfg_ing_hasdata,
    ing_cfg_ready,
    cfg_br,
    cfg_ct_en,
    cred_ing_lim_valid,
    cred_ing_lim_hdr,
    cred_ing_lim_data,
    cred_ing_inf_hdr,
    cred_ing_inf_data,
    cred_ing_rx_clr,
    ing_cred_rx_valid,
    ing_cred_rx_cls,
    ing_cred_rx_data,
    ing_cred_ret_valid,
    ing_cred_ret_cls,
    ing_cred_ret_data,
    ing_cred_ret_held,
    ing_err_evt,
    ing_err_hlog_valid,
    ing_err_hlog,
    ing_err_msg_valid,
    ing_err_msg_code,
    ing_err_msg_fn,
    ing_err_msg_fwd,
    ing_idle,
    fo_ing_discard,
    fo_ing_park_discard,
    ing_fo_park_path
);

  /* verilator lint_off UNUSEDPARAM */  // shared include files hold more names than one module uses
  `include "cs_params.vh"
  `include "cs_cfg.vh"
  `include "cs_desc.vh"
  `include "cs_err.vh"
  `include "cs_ing.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire dll_ing_valid;
  input wire dll_ing_sop;
  input wire dll_ing_eop;
  input wire [W*CS_DW_BITS-1:0] dll_ing_data;
  input wire [CW-1:0] dll_ing_cnt;
  input wire dll_ing_bad;
  output wire ing_dll_ready;
  input wire [NUM_SLOTS-1:0] dll_ing_dl_up;

  output wire [NW-1:0] ing_sb_wr_req;
  output wire [NW*CS_CLS_W-1:0] ing_sb_wr_cls;
  output wire [NW*CS_SB_BANKS-1:0] ing_sb_wr_excl;
  input wire [NW-1:0] sb_ing_wr_gnt;
  input wire [NW*CS_CELL_W-1:0] sb_ing_wr_cell;
  output wire [NW*CS_CELL_BITS-1:0] ing_sb_wr_data;
  output wire [NW*CS_CELL_PAR_W-1:0] ing_sb_wr_par;

  input wire voq_ing_link_ready;
  input wire [CS_DESC_IDX_W-1:0] voq_ing_link_idx;
  output wire ing_voq_link_valid;
  output wire [CS_DESC_DATA_W-1:0] ing_voq_link_desc;
  output wire [NUM_SLOTS+2-1:0] ing_voq_link_tmask;
  output wire ing_voq_close_valid;
  output wire [CS_DESC_IDX_W-1:0] ing_voq_close_idx;
  output wire [CS_D_CELLS_W-1:0] ing_voq_close_cells;
  output wire [CS_D_NCELLS_W-1:0] ing_voq_close_ncell;
  output wire ing_voq_close_bad;
  output wire [CS_D_DIGEST_W-1:0] ing_voq_close_digest;
  output wire ing_voq_drop_valid;
  input wire voq_ing_drop_ready;
  output wire [CS_D_CELLS_W-1:0] ing_voq_drop_cells;
  output wire [CS_D_NCELLS_W-1:0] ing_voq_drop_ncell;
  output wire [CS_CLS_W-1:0] ing_voq_drop_cls;
  output wire [CS_CT_W-1:0] ing_ct;

  output wire ing_ort_lk_valid;
  output wire [CS_ING_CPL_HDR_W-1:0] ing_ort_lk_hdr;
  output wire [CS_ING_TBL_W-1:0] ing_ort_lk_tbl;
  output wire ing_ort_lk_upalso;
  output wire ing_ort_lk_retry;
  output wire ing_ort_lk_final;
  output wire ing_ort_park_room;
  input wire ort_ing_lk_done;
  input wire ort_ing_lk_hit;
  input wire ort_ing_lk_wait;
  input wire ort_ing_lk_park;
  input wire ort_ing_lk_path;
  input wire ort_ing_lk_moved;
  input wire [CS_ING_TBL_W-1:0] ort_ing_lk_tbl;
  input wire [CS_ORT_UP_IDX_W-1:0] ort_ing_lk_idx;
  input wire ort_ing_lk_last;
  input wire ort_ing_cl_void;
  input wire [CS_NUM_UP-1:0] ort_ing_reuse_valid;
  input wire [CS_NUM_UP*CS_KEY_W-1:0] ort_ing_reuse_key;
  output wire ing_ort_cl_valid;
  output wire [CS_ING_TBL_W-1:0] ing_ort_cl_tbl;
  output wire [CS_ORT_UP_IDX_W-1:0] ing_ort_cl_idx;
  output wire ing_ort_cl_good;
  output wire ing_ort_ln_valid;

  input wire cont_ing_inj_valid;
  input wire [CS_ING_CPL_HDR_W-1:0] cont_ing_inj_hdr;
  input wire cont_ing_inj_track;
  output wire ing_cont_inj_ready;
  input wire [NUM_SLOTS-1:0] cont_contained;
  input wire [NUM_SLOTS-1:0] cfg_slot_ca;

  input wire cfg_ing_valid;
  input wire [CS_HDR_BITS-1:0] cfg_ing_hdr;
  input wire [CS_DW_BITS-1:0] cfg_ing_data;
  input wire cfg_ing_hasdata;
  output wire ing_cfg_ready;

  input wire [(1+NUM_SLOTS)*CS_BRCFG_W-1:0] cfg_br;
  input wire cfg_ct_en;

  input wire cred_ing_lim_valid;
  input wire [CS_NUM_CLS*CS_FC_HDR_W-1:0] cred_ing_lim_hdr;
  input wire [CS_NUM_CLS*CS_FC_DATA_W-1:0] cred_ing_lim_data;
  input wire [CS_NUM_CLS-1:0] cred_ing_inf_hdr;
  input wire [CS_NUM_CLS-1:0] cred_ing_inf_data;
  input wire cred_ing_rx_clr;
  output wire ing_cred_rx_valid;
  output wire [CS_CLS_W-1:0] ing_cred_rx_cls;
  output wire [CS_DCRED_W-1:0] ing_cred_rx_data;
  output wire ing_cred_ret_valid;
  output wire [CS_CLS_W-1:0] ing_cred_ret_cls;
  output wire [CS_FC_DATA_W-1:0] ing_cred_ret_data;
  output wire ing_cred_ret_held;

  output wire [CS_EVT_W-1:0] ing_err_evt;
  output wire ing_err_hlog_valid;
  output wire [CS_HDR_BITS-1:0] ing_err_hlog;
  output wire ing_err_msg_valid;
  output wire [CS_ING_MSG_CODE_W-1:0] ing_err_msg_code;
  output wire [CS_IR_MSGFN_W-1:0] ing_err_msg_fn;
  output wire ing_err_msg_fwd;
  // no tlp taken and not yet finished, for the failover engine
  output wire ing_idle;
  // failover gave up draining the dead port
  input wire fo_ing_discard;
  // the same for each upstream path, and the parked tlps whose reads are
  // tracked on each
  input wire [CS_NUM_UP-1:0] fo_ing_park_discard;
  output wire [CS_NUM_UP-1:0] ing_fo_park_path;

  localparam integer IS_MGMT = (PORT == NUM_SLOTS + 2) ? 1 : 0;
  localparam integer OWN_BR = (PORT >= CS_PORT_DS0 && PORT < CS_PORT_DS0 + NUM_SLOTS) ? 1 + PORT - CS_PORT_DS0 : 0;

  wire beat_valid_p1;
  wire beat_sop_p1;
  wire beat_eop_p1;
  wire [W*CS_DW_BITS-1:0] beat_data_p1;
  wire beat_inj_p1;
  wire beat_track_p1;
  wire [CS_STAMP_W-1:0] beat_stamp_p1;
  wire end_valid_p2;
  wire [CS_ER_W-1:0] end_rec_p2;
  wire ecrc_valid_p4;
  wire ecrc_err_p4;
  wire cell_space_ok;
  wire tlp_pop;
  wire [CS_NUM_UP-1:0] park_hold;
  wire ecrc_chk_en = (IS_MGMT == 0) && cfg_br[OWN_BR*CS_BRCFG_W+CS_BR_ECRC_CHK_BIT];

  cs_ing_rx #(
      .W   (W),
      .CW  (CW),
      .MGMT(IS_MGMT)
  ) u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .dll_ing_valid     (dll_ing_valid),
      .dll_ing_sop       (dll_ing_sop),
      .dll_ing_eop       (dll_ing_eop),
      .dll_ing_data      (dll_ing_data),
      .dll_ing_cnt       (dll_ing_cnt),
      .dll_ing_bad       (dll_ing_bad),
      .ing_dll_ready     (ing_dll_ready),
      .cont_ing_inj_valid(cont_ing_inj_valid),
      .cont_ing_inj_hdr  (cont_ing_inj_hdr),
      .cont_ing_inj_track(cont_ing_inj_track),
      .ing_cont_inj_ready(ing_cont_inj_ready),
      .cfg_ing_valid     (cfg_ing_valid),
      .cfg_ing_hdr       (cfg_ing_hdr),
      .cfg_ing_data      (cfg_ing_data),
      .cfg_ing_hasdata   (cfg_ing_hasdata),
      .ing_cfg_ready     (ing_cfg_ready),
      .ecrc_chk_en       (ecrc_chk_en),
      .cell_space_ok     (cell_space_ok),
      .tlp_pop           (tlp_pop),
      .beat_valid_p1     (beat_valid_p1),
      .beat_sop_p1       (beat_sop_p1),
      .beat_eop_p1       (beat_eop_p1),
      .beat_data_p1      (beat_data_p1),
      .beat_inj_p1       (beat_inj_p1),
      .beat_track_p1     (beat_track_p1),
      .beat_stamp_p1     (beat_stamp_p1),
      .end_valid_p2      (end_valid_p2),
      .end_rec_p2        (end_rec_p2),
      .ecrc_valid_p4     (ecrc_valid_p4),
      .ecrc_err_p4       (ecrc_err_p4)
  );

  // header pipeline
  wire                     hdr_valid_p2;
  wire [  CS_HDR_BITS-1:0] hdr_p2;
  wire [   CS_DW_BITS-1:0] inl_p2;
  wire [   CS_STAMP_W-1:0] stamp_p2;
  wire                     inj_p2;
  wire                     track_p2;
  wire                     malf_p2;
  wire [CS_ING_KIND_W-1:0] kind_p2;
  wire [     CS_CLS_W-1:0] cls_p2;
  wire [    NUM_SLOTS-1:0] win_p2;
  wire                     usp_win_p2;
  wire [    NUM_SLOTS-1:0] bus_in_p2;
  wire [    NUM_SLOTS-1:0] bus_sec_p2;
  wire                     usp_bus_in_p2;
  wire                     usp_bus_sec_p2;
  wire                     sv_ok_p2;
  wire [    NUM_SLOTS-1:0] rq_in_p2;
  wire [ CS_IR_BCNT_W-1:0] bcnt_p2;
  wire [CS_IR_LADDR_W-1:0] laddr_p2;
  wire                     rec_valid_p3;
  wire [      CS_IR_W-1:0] rec_p3;

  cs_ing_parse #(
      .NUM_SLOTS(NUM_SLOTS),
      .PORT     (PORT)
  ) u_parse (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid_p1 (beat_valid_p1),
      .beat_sop_p1   (beat_sop_p1),
      .beat_head_p1  (beat_data_p1[CS_ING_HEAD_W-1:0]),
      .beat_inj_p1   (beat_inj_p1),
      .beat_track_p1 (beat_track_p1),
      .beat_stamp_p1 (beat_stamp_p1),
      .cfg_br        (cfg_br),
      .hdr_valid_p2  (hdr_valid_p2),
      .hdr_p2        (hdr_p2),
      .inl_p2        (inl_p2),
      .stamp_p2      (stamp_p2),
      .inj_p2        (inj_p2),
      .track_p2      (track_p2),
      .malf_p2       (malf_p2),
      .kind_p2       (kind_p2),
      .cls_p2        (cls_p2),
      .win_p2        (win_p2),
      .usp_win_p2    (usp_win_p2),
      .bus_in_p2     (bus_in_p2),
      .bus_sec_p2    (bus_sec_p2),
      .usp_bus_in_p2 (usp_bus_in_p2),
      .usp_bus_sec_p2(usp_bus_sec_p2),
      .sv_ok_p2      (sv_ok_p2),
      .rq_in_p2      (rq_in_p2),
      .bcnt_p2       (bcnt_p2),
      .laddr_p2      (laddr_p2)
  );

  cs_ing_route #(
      .NUM_SLOTS(NUM_SLOTS),
      .PORT     (PORT)
  ) u_route (
      .clk           (clk),
      .rst_n         (rst_n),
      .hdr_valid_p2  (hdr_valid_p2),
      .hdr_p2        (hdr_p2),
      .inl_p2        (inl_p2),
      .stamp_p2      (stamp_p2),
      .inj_p2        (inj_p2),
      .track_p2      (track_p2),
      .malf_p2       (malf_p2),
      .kind_p2       (kind_p2),
      .cls_p2        (cls_p2),
      .win_p2        (win_p2),
      .usp_win_p2    (usp_win_p2),
      .bus_in_p2     (bus_in_p2),
      .bus_sec_p2    (bus_sec_p2),
      .usp_bus_in_p2 (usp_bus_in_p2),
      .usp_bus_sec_p2(usp_bus_sec_p2),
      .sv_ok_p2      (sv_ok_p2),
      .rq_in_p2      (rq_in_p2),
      .bcnt_p2       (bcnt_p2),
      .laddr_p2      (laddr_p2),
      .cfg_br        (cfg_br),
      .cont_contained(cont_contained),
      .cfg_slot_ca   (cfg_slot_ca),
      .dll_ing_dl_up (dll_ing_dl_up),
      .rec_valid_p3  (rec_valid_p3),
      .rec_p3        (rec_p3)
  );

  // payload cells
  wire                        crec_valid;
  wire [    CS_D_CELLS_W-1:0] crec_cells;
  wire [   CS_D_NCELLS_W-1:0] crec_ncells;
  wire                        coll_active;
  wire [      CS_STAMP_W-1:0] coll_stamp;
  wire [CS_CELLS_PER_TLP-1:0] coll_valid;
  wire [    CS_D_CELLS_W-1:0] coll_cells;
  wire [              NW-1:0] wr_req;

  cs_ing_cell #(
      .W (W),
      .NW(NW)
  ) u_cell (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid_p1 (beat_valid_p1 && (IS_MGMT == 0)),
      .beat_sop_p1   (beat_sop_p1),
      .beat_eop_p1   (beat_eop_p1),
      .beat_data_p1  (beat_data_p1),
      .beat_stamp_p1 (beat_stamp_p1),
      .cell_space_ok (cell_space_ok),
      .ing_sb_wr_req (wr_req),
      .ing_sb_wr_cls (ing_sb_wr_cls),
      .ing_sb_wr_excl(ing_sb_wr_excl),
      .sb_ing_wr_gnt (sb_ing_wr_gnt & {NW{IS_MGMT == 0}}),
      .sb_ing_wr_cell(sb_ing_wr_cell),
      .ing_sb_wr_data(ing_sb_wr_data),
      .ing_sb_wr_par (ing_sb_wr_par),
      .crec_valid    (crec_valid),
      .crec_cells    (crec_cells),
      .crec_ncells   (crec_ncells),
      .coll_active   (coll_active),
      .coll_stamp    (coll_stamp),
      .coll_valid    (coll_valid),
      .coll_cells    (coll_cells)
  );

  assign ing_sb_wr_req = wr_req & {NW{IS_MGMT == 0}};

  cs_ing_link #(
      .NUM_SLOTS(NUM_SLOTS),
      .PORT     (PORT)
  ) u_link (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rec_valid_p3        (rec_valid_p3),
      .rec_p3              (rec_p3),
      .end_valid_p2        (end_valid_p2),
      .end_rec_p2          (end_rec_p2),
      .ecrc_valid_p4       (ecrc_valid_p4),
      .ecrc_err_p4         (ecrc_err_p4),
      .crec_valid          (crec_valid),
      .crec_cells          (crec_cells),
      .crec_ncells         (crec_ncells),
      .coll_active         (coll_active),
      .coll_stamp          (coll_stamp),
      .coll_valid          (coll_valid),
      .coll_cells          (coll_cells),
      .tlp_pop             (tlp_pop),
      .cfg_ct_en           (cfg_ct_en),
      .ing_discard         (fo_ing_discard),
      .voq_ing_link_ready  (voq_ing_link_ready),
      .voq_ing_link_idx    (voq_ing_link_idx),
      .ing_voq_link_valid  (ing_voq_link_valid),
      .ing_voq_link_desc   (ing_voq_link_desc),
      .ing_voq_link_tmask  (ing_voq_link_tmask),
      .ing_voq_close_valid (ing_voq_close_valid),
      .ing_voq_close_idx   (ing_voq_close_idx),
      .ing_voq_close_cells (ing_voq_close_cells),
      .ing_voq_close_ncell (ing_voq_close_ncell),
      .ing_voq_close_bad   (ing_voq_close_bad),
      .ing_voq_close_digest(ing_voq_close_digest),
      .ing_voq_drop_valid  (ing_voq_drop_valid),
      .voq_ing_drop_ready  (voq_ing_drop_ready),
      .ing_voq_drop_cells  (ing_voq_drop_cells),
      .ing_voq_drop_ncell  (ing_voq_drop_ncell),
      .ing_voq_drop_cls    (ing_voq_drop_cls),
      .ing_ct              (ing_ct),
      .ing_ort_lk_valid    (ing_ort_lk_valid),
      .ing_ort_lk_hdr      (ing_ort_lk_hdr),
      .ing_ort_lk_tbl      (ing_ort_lk_tbl),
      .ing_ort_lk_upalso   (ing_ort_lk_upalso),
      .ing_ort_lk_retry    (ing_ort_lk_retry),
      .ing_ort_lk_final    (ing_ort_lk_final),
      .ing_ort_park_room   (ing_ort_park_room),
      .ort_ing_lk_done     (ort_ing_lk_done),
      .ort_ing_lk_hit      (ort_ing_lk_hit),
      .ort_ing_lk_wait     (ort_ing_lk_wait),
      .ort_ing_lk_park     (ort_ing_lk_park),
      .ort_ing_lk_path     (ort_ing_lk_path),
      .ort_ing_lk_moved    (ort_ing_lk_moved),
      .ort_ing_lk_tbl      (ort_ing_lk_tbl),
      .ort_ing_lk_idx      (ort_ing_lk_idx),
      .ort_ing_lk_last     (ort_ing_lk_last),
      .ort_ing_cl_void     (ort_ing_cl_void),
      .ort_ing_reuse_valid (ort_ing_reuse_valid),
      .ort_ing_reuse_key   (ort_ing_reuse_key),
      .ing_ort_cl_valid    (ing_ort_cl_valid),
      .ing_ort_cl_tbl      (ing_ort_cl_tbl),
      .ing_ort_cl_idx      (ing_ort_cl_idx),
      .ing_ort_cl_good     (ing_ort_cl_good),
      .ing_ort_ln_valid    (ing_ort_ln_valid),
      .park_discard        (fo_ing_park_discard),
      .park_hold           (park_hold),
      .cred_ing_lim_valid  (cred_ing_lim_valid),
      .cred_ing_lim_hdr    (cred_ing_lim_hdr),
      .cred_ing_lim_data   (cred_ing_lim_data),
      .cred_ing_inf_hdr    (cred_ing_inf_hdr),
      .cred_ing_inf_data   (cred_ing_inf_data),
      .cred_ing_rx_clr     (cred_ing_rx_clr),
      .ing_cred_rx_valid   (ing_cred_rx_valid),
      .ing_cred_rx_cls     (ing_cred_rx_cls),
      .ing_cred_rx_data    (ing_cred_rx_data),
      .ing_cred_ret_valid  (ing_cred_ret_valid),
      .ing_cred_ret_cls    (ing_cred_ret_cls),
      .ing_cred_ret_data   (ing_cred_ret_data),
      .ing_cred_ret_held   (ing_cred_ret_held),
      .ing_err_evt         (ing_err_evt),
      .ing_err_hlog_valid  (ing_err_hlog_valid),
      .ing_err_hlog        (ing_err_hlog),
      .ing_err_msg_valid   (ing_err_msg_valid),
      .ing_err_msg_code    (ing_err_msg_code),
      .ing_err_msg_fn      (ing_err_msg_fn),
      .ing_err_msg_fwd     (ing_err_msg_fwd)
  );

  // tlps taken and not yet finished, and parked ones whose reads are
  // tracked on this port's own path
  reg [3:0] idle_tlps_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_tlps_q <= 4'd0;
    else
      idle_tlps_q <= idle_tlps_q + {3'd0, (dll_ing_valid && ing_dll_ready && dll_ing_sop) ||
          (cont_ing_inj_valid && ing_cont_inj_ready) || (cfg_ing_valid && ing_cfg_ready)} - {3'd0, tlp_pop};
  end
  localparam integer OWN_PATH = (PORT == 1) ? 1 : 0;
  assign ing_idle = (idle_tlps_q == 4'd0) && !park_hold[OWN_PATH];
  assign ing_fo_park_path = park_hold;

endmodule
