module cs_switch #(
    parameter integer NUM_SLOTS = 8,
    parameter integer SB_CELLS_PER_BANK = 128,
    // slot power on to PERST# release, 100 ms at 400 MHz
    parameter integer PERST_CYCLES = 40000000
) (
    clk,
    rst_n,
    pclk,
    presetn,
    up_rx_valid,
    up_rx_data,
    up_rx_dw_valid,
    up_rx_sop,
    up_rx_dllp,
    up_rx_eop,
    up_rx_edb,
    up_rx_err,
    up_tx_valid,
    up_tx_ready,
    up_tx_data,
    up_tx_dw_valid,
    up_tx_sop,
    up_tx_dllp,
    up_tx_eop,
    up_tx_edb,
    up_link_up,
    up_link_retrain,
    up_link_speed,
    up_link_width,
    up_dl_down,
    up_retrain_req,
    up_link_disable,
    up_hot_reset,
    ds_rx_valid,
    ds_rx_data,
    ds_rx_dw_valid,
    ds_rx_sop,
    ds_rx_dllp,
    ds_rx_eop,
    ds_rx_edb,
    ds_rx_err,
    ds_tx_valid,
    ds_tx_ready,
    ds_tx_data,
    ds_tx_dw_valid,
    ds_tx_sop,
    ds_tx_dllp,
    ds_tx_eop,
    ds_tx_edb,
    ds_link_up,
    ds_link_retrain,
    ds_link_speed,
    ds_link_width,
    ds_dl_down,
    ds_retrain_req,
    ds_link_disable,
    ds_hot_reset,
    ds_present,
    ds_attn_button,
    ds_mrl_open,
    ds_pwr_fault,
    ds_pwr_en,
    ds_perst_n,
    ds_attn_ind,
    ds_pwr_ind,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    sp_irq
);

  /* verilator lint_off UNUSEDPARAM */  // shared include files hold more than the top uses
  `include "cs_params.vh"
  `include "cs_desc.vh"
  `include "cs_cfg.vh"
  `include "cs_err.vh"
  `include "cs_tlp.vh"
  `include "cs_ort.vh"
  `include "cs_sbuf.vh"
  `include "cs_fover.vh"
  `include "cs_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = NUM_SLOTS + 2;
  localparam integer NS = NUM_SLOTS + 3;
  localparam integer MGMT = NUM_SLOTS + 2;
  localparam integer NWR = NUM_SLOTS + 4;
  localparam integer NFN = NUM_SLOTS + 1;
  localparam integer NQ = (NUM_SLOTS + 2) * CS_NUM_CLS;
  localparam integer NT = NUM_SLOTS + 2;
  localparam integer IW = CS_DESC_IDX_W;
  localparam integer SW = CS_PORT_W;
  localparam integer EW = CS_EVT_W;
  localparam integer HW = CS_HDR_BITS;
  localparam integer UPW = CS_ORT_UP_IDX_W;

  // shared buffer reservations per port and class
  localparam integer SB_RESV_UP_P = 88;
  localparam integer SB_RESV_UP_NP = 32;
  localparam integer SB_RESV_UP_CPL = 88;
  localparam integer SB_RESV_DS_P = 44;
  localparam integer SB_RESV_DS_NP = 16;
  localparam integer SB_RESV_DS_CPL = 44;

  // the lending pool shrinks with the slot count and bank depth, so the
  // credit manager takes its size from here and not from its own default
  localparam integer SB_POOL_CELLS = CS_SB_BANKS * SB_CELLS_PER_BANK
      - CS_NUM_UP * (SB_RESV_UP_P + SB_RESV_UP_NP + SB_RESV_UP_CPL)
      - NUM_SLOTS * (SB_RESV_DS_P + SB_RESV_DS_NP + SB_RESV_DS_CPL);

  // clocks and resets
  input wire clk;
  input wire rst_n;
  input wire pclk;
  input wire presetn;

  // upstream mac streams
  input wire [CS_NUM_UP-1:0] up_rx_valid;
  input wire [CS_NUM_UP*CS_UP_BITS-1:0] up_rx_data;
  input wire [CS_NUM_UP*CS_UP_DW-1:0] up_rx_dw_valid;
  input wire [CS_NUM_UP*CS_UP_SEG-1:0] up_rx_sop;
  input wire [CS_NUM_UP*CS_UP_SEG-1:0] up_rx_dllp;
  input wire [CS_NUM_UP*CS_UP_DW-1:0] up_rx_eop;
  input wire [CS_NUM_UP*CS_UP_DW-1:0] up_rx_edb;
  input wire [CS_NUM_UP-1:0] up_rx_err;
  output wire [CS_NUM_UP-1:0] up_tx_valid;
  input wire [CS_NUM_UP-1:0] up_tx_ready;
  output wire [CS_NUM_UP*CS_UP_BITS-1:0] up_tx_data;
  output wire [CS_NUM_UP*CS_UP_DW-1:0] up_tx_dw_valid;
  output wire [CS_NUM_UP*CS_UP_SEG-1:0] up_tx_sop;
  output wire [CS_NUM_UP*CS_UP_SEG-1:0] up_tx_dllp;
  output wire [CS_NUM_UP*CS_UP_DW-1:0] up_tx_eop;
  output wire [CS_NUM_UP*CS_UP_DW-1:0] up_tx_edb;
  input wire [CS_NUM_UP-1:0] up_link_up;
  input wire [CS_NUM_UP-1:0] up_link_retrain;
  input wire [CS_NUM_UP*CS_LINK_SPEED_W-1:0] up_link_speed;
  input wire [CS_NUM_UP*CS_LINK_WIDTH_W-1:0] up_link_width;
  output wire [CS_NUM_UP-1:0] up_dl_down;
  output wire [CS_NUM_UP-1:0] up_retrain_req;
  output wire [CS_NUM_UP-1:0] up_link_disable;
  input wire [CS_NUM_UP-1:0] up_hot_reset;

  // slot mac streams
  input wire [NUM_SLOTS-1:0] ds_rx_valid;
  input wire [NUM_SLOTS*CS_DS_BITS-1:0] ds_rx_data;
  input wire [NUM_SLOTS*CS_DS_DW-1:0] ds_rx_dw_valid;
  input wire [NUM_SLOTS*CS_DS_SEG-1:0] ds_rx_sop;
  input wire [NUM_SLOTS*CS_DS_SEG-1:0] ds_rx_dllp;
  input wire [NUM_SLOTS*CS_DS_DW-1:0] ds_rx_eop;
  input wire [NUM_SLOTS*CS_DS_DW-1:0] ds_rx_edb;
  input wire [NUM_SLOTS-1:0] ds_rx_err;
  output wire [NUM_SLOTS-1:0] ds_tx_valid;
  input wire [NUM_SLOTS-1:0] ds_tx_ready;
  output wire [NUM_SLOTS*CS_DS_BITS-1:0] ds_tx_data;
  output wire [NUM_SLOTS*CS_DS_DW-1:0] ds_tx_dw_valid;
  output wire [NUM_SLOTS*CS_DS_SEG-1:0] ds_tx_sop;
  output wire [NUM_SLOTS*CS_DS_SEG-1:0] ds_tx_dllp;
  output wire [NUM_SLOTS*CS_DS_DW-1:0] ds_tx_eop;
  output wire [NUM_SLOTS*CS_DS_DW-1:0] ds_tx_edb;
  input wire [NUM_SLOTS-1:0] ds_link_up;
  input wire [NUM_SLOTS-1:0] ds_link_retrain;
  input wire [NUM_SLOTS*CS_LINK_SPEED_W-1:0] ds_link_speed;
  input wire [NUM_SLOTS*CS_LINK_WIDTH_W-1:0] ds_link_width;
  output wire [NUM_SLOTS-1:0] ds_dl_down;
  output wire [NUM_SLOTS-1:0] ds_retrain_req;
  output wire [NUM_SLOTS-1:0] ds_link_disable;
  output wire [NUM_SLOTS-1:0] ds_hot_reset;

  // slot sideband
  input wire [NUM_SLOTS-1:0] ds_present;
  input wire [NUM_SLOTS-1:0] ds_attn_button;
  input wire [NUM_SLOTS-1:0] ds_mrl_open;
  input wire [NUM_SLOTS-1:0] ds_pwr_fault;
  output wire [NUM_SLOTS-1:0] ds_pwr_en;
  output wire [NUM_SLOTS-1:0] ds_perst_n;
  output wire [NUM_SLOTS*CS_IND_W-1:0] ds_attn_ind;
  output wire [NUM_SLOTS*CS_IND_W-1:0] ds_pwr_ind;

  // service processor
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [CS_APB_ADDR_W-1:0] paddr;
  input wire [CS_REG_W-1:0] pwdata;
  input wire [CS_REG_BE_W-1:0] pstrb;
  output wire [CS_REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire sp_irq;

  // core reset
  wire core_rst_n;

  cs_rst_sync u_core_rst (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  // shared buffer
  wire sb_init_done;
  wire [NWR-1:0] ing_sb_wr_req;
  wire [NWR*CS_CLS_W-1:0] ing_sb_wr_cls;
  wire [NWR*CS_SB_BANKS-1:0] ing_sb_wr_excl;
  wire [NWR-1:0] sb_ing_wr_gnt;
  wire [NWR*CS_CELL_W-1:0] sb_ing_wr_cell;
  wire [NWR*CS_CELL_BITS-1:0] ing_sb_wr_data;
  wire [NWR*CS_CELL_PAR_W-1:0] ing_sb_wr_par;
  wire [NWR-1:0] egr_sb_rd_req;
  wire [NWR*CS_CELL_W-1:0] egr_sb_rd_cell;
  wire [NWR-1:0] sb_egr_rd_gnt;
  wire [NWR-1:0] sb_egr_rd_valid;
  wire [NWR*CS_CELL_BITS-1:0] sb_egr_rd_data;
  wire [NWR*CS_CELL_PAR_W-1:0] sb_egr_rd_par;
  wire [NWR-1:0] sb_egr_rd_uncorr;
  wire [NWR-1:0] voq_sb_free_valid;
  wire [NWR*CS_CELL_W-1:0] voq_sb_free_cell;
  wire [NWR*CS_CLS_W-1:0] voq_sb_free_cls;
  wire [CS_SB_CNT_W-1:0] sb_cred_pool_free;
  wire [(NUM_SLOTS+2)*CS_NUM_CLS*CS_SB_CNT_W-1:0] sb_cred_used;
  wire [EW-1:0] sb_err_evt;
  wire [CS_SB_ERRCNT_W-1:0] sb_sbe_count;
  wire [CS_SB_ERRCNT_W-1:0] sb_dbe_count;

  // queues and crossbar
  wire [NS*NQ-1:0] voq_xb_cand;
  wire [NS*NQ*CS_DCRED_W-1:0] voq_xb_cand_dcred;
  wire [NS-1:0] xb_voq_req_valid;
  wire [NS*CS_TGT_W-1:0] xb_voq_req_tgt;
  wire [NS*CS_CLS_W-1:0] xb_voq_req_cls;
  wire [NS-1:0] voq_xb_ans_valid;
  wire [NS-1:0] voq_xb_ans_acc;
  wire [NS*CS_DESC_DATA_W-1:0] voq_xb_ans_desc;
  wire [NS*IW-1:0] voq_xb_ans_idx;
  wire [NS-1:0] voq_xb_ans_uncorr;
  wire [NS*NT-1:0] voq_xb_bc_offer;
  wire [NS*NT-1:0] xb_voq_bc_req;
  wire [NS*NT-1:0] voq_xb_bc_acc;
  wire [NS*IW-1:0] voq_xb_bc_idx;
  wire [NS*CS_DESC_DATA_W-1:0] voq_xb_bc_desc;
  wire [NS*NS-1:0] xb_voq_commit_valid;
  wire [NS*NS*IW-1:0] xb_voq_commit_idx;
  wire [NS*NS-1:0] xb_voq_commit_drop;
  wire [NS*NS-1:0] xb_voq_rb_valid;
  wire [NS*NS*CS_CLS_W-1:0] xb_voq_rb_cls;
  wire [NS*NS*IW-1:0] xb_voq_rb_idx;
  wire [NS*CS_CT_W-1:0] ing_xb_ct;
  wire [NS-1:0] fo_xb_bind;
  wire [NS*CS_NUM_CLS-1:0] fo_xb_hold;
  wire [NS*NS*CS_NUM_CLS-1:0] xb_egr_cand;
  wire [NS*NS*CS_NUM_CLS*CS_DCRED_W-1:0] xb_egr_cand_dcred;
  wire [NS-1:0] egr_xb_req_valid;
  wire [NS*SW-1:0] egr_xb_req_src;
  wire [NS*CS_CLS_W-1:0] egr_xb_req_cls;
  wire [NS-1:0] xb_egr_req_done;
  wire [NS-1:0] xb_egr_req_acc;
  wire [NS-1:0] xb_egr_desc_valid;
  wire [NS*CS_DESC_DATA_W-1:0] xb_egr_desc;
  wire [NS*SW-1:0] xb_egr_desc_src;
  wire [NS*IW-1:0] xb_egr_desc_idx;
  wire [NS-1:0] xb_egr_desc_uncorr;
  wire [NS*CS_CT_W-1:0] xb_egr_ct;
  wire [NS-1:0] egr_xb_commit_valid;
  wire [NS*SW-1:0] egr_xb_commit_src;
  wire [NS*IW-1:0] egr_xb_commit_idx;
  wire [NS-1:0] egr_xb_commit_drop;
  wire [NS-1:0] egr_xb_rb_valid;
  wire [NS*SW-1:0] egr_xb_rb_src;
  wire [NS*CS_CLS_W-1:0] egr_xb_rb_cls;
  wire [NS*IW-1:0] egr_xb_rb_idx;
  wire [NS*EW-1:0] voq_err_evt;

  // credits
  wire [NL-1:0] dll_cred_fc_valid;
  wire [NL-1:0] dll_cred_fc_init;
  wire [2*NL-1:0] dll_cred_fc_cls;
  wire [8*NL-1:0] dll_cred_fc_hdr;
  wire [12*NL-1:0] dll_cred_fc_data;
  wire [NL-1:0] dll_cred_dl_active;
  wire [24*NL-1:0] cred_dll_adv_hdr;
  wire [36*NL-1:0] cred_dll_adv_data;
  wire [3*NL-1:0] cred_dll_upd_req;
  wire [NL-1:0] egr_cred_take_valid;
  wire [2*NL-1:0] egr_cred_take_cls;
  wire [12*NL-1:0] egr_cred_take_data;
  wire [NL-1:0] egr_cred_give_valid;
  wire [2*NL-1:0] egr_cred_give_cls;
  wire [8*NL-1:0] egr_cred_give_hdr;
  wire [12*NL-1:0] egr_cred_give_data;
  wire [24*NL-1:0] cred_egr_hdr_avail;
  wire [36*NL-1:0] cred_egr_data_avail;
  wire [NL-1:0] voq_cred_ret_valid;
  wire [2*NL-1:0] voq_cred_ret_cls;
  wire [6*NL-1:0] voq_cred_ret_data;
  wire [NL-1:0] ing_cred_rx_valid;
  wire [2*NL-1:0] ing_cred_rx_cls;
  wire [6*NL-1:0] ing_cred_rx_data;
  wire [NL-1:0] ing_cred_ret_valid;
  wire [2*NL-1:0] ing_cred_ret_cls;
  wire [12*NL-1:0] ing_cred_ret_data;
  wire [NL-1:0] ing_cred_ret_held;
  wire [NL-1:0] ing_cred_idle;
  wire [NL-1:0] dll_cred_rx_start;
  wire [NL-1:0] dll_cred_rx_drained;
  wire [NL-1:0] cred_ing_lim_valid;
  wire [24*NL-1:0] cred_ing_lim_hdr;
  wire [36*NL-1:0] cred_ing_lim_data;
  wire [3*NL-1:0] cred_ing_inf_hdr;
  wire [3*NL-1:0] cred_ing_inf_data;
  wire [NL-1:0] cred_ing_rx_clr;

  // request tracker
  wire [NL*UPW-1:0] ort_egr_rsv_idx;
  wire [NL*UPW-1:0] ort_egr_rsv_next;
  wire [NL*CS_ORT_OFFER_W-1:0] ort_egr_rsv_avail;
  wire [NL-1:0] egr_ort_rsv_valid;
  wire [NL-1:0] egr_ort_key_valid;
  wire [NL*UPW-1:0] egr_ort_key_idx;
  wire [NL*HW-1:0] egr_ort_key_hdr;
  wire [NL-1:0] egr_ort_free_valid;
  wire [NL*UPW-1:0] egr_ort_free_idx;
  wire [NL-1:0] egr_ort_qk_valid;
  wire [NL*CS_KEY_W-1:0] egr_ort_qk_key;
  wire [NL-1:0] egr_ort_qk_new;
  wire [NL*UPW-1:0] egr_ort_qk_idx;
  wire [NL-1:0] ort_egr_qk_hold;
  wire fo_ort_cp_valid;
  wire [UPW-1:0] fo_ort_cp_idx;
  wire [NL-1:0] ing_ort_lk_valid;
  wire [NL*96-1:0] ing_ort_lk_hdr;
  wire [NL*4-1:0] ing_ort_lk_tbl;
  wire [NL-1:0] ing_ort_lk_upalso;
  wire [NL-1:0] ort_ing_lk_done;
  wire [NL-1:0] ort_ing_lk_hit;
  wire [NL-1:0] ort_ing_lk_wait;
  wire [NL*4-1:0] ort_ing_lk_tbl;
  wire [NL*UPW-1:0] ort_ing_lk_idx;
  wire [NL-1:0] ort_ing_lk_last;
  wire [NL-1:0] ort_ing_cl_void;
  wire [NL-1:0] ing_ort_cl_valid;
  wire [NL*4-1:0] ing_ort_cl_tbl;
  wire [NL*UPW-1:0] ing_ort_cl_idx;
  wire [NL-1:0] ing_ort_cl_good;
  wire [CS_NUM_UP-1:0] up_ort_ln_valid;
  wire [CS_NUM_UP-1:0] up_ort_lk_retry;
  wire [CS_NUM_UP-1:0] up_ort_lk_final;
  wire [CS_NUM_UP-1:0] up_ort_park_room;
  wire [CS_NUM_UP-1:0] ort_up_lk_park;
  wire [CS_NUM_UP-1:0] ort_up_lk_path;
  wire [CS_NUM_UP-1:0] ort_up_lk_moved;
  wire [CS_NUM_UP-1:0] ort_up_reuse_valid;
  wire [CS_NUM_UP*CS_KEY_W-1:0] ort_up_reuse_key;
  wire [CS_NUM_UP*CS_NUM_UP-1:0] up_park_path;
  wire [CS_NUM_UP-1:0] up_ort_ln_taken;
  wire [CS_NUM_UP*CS_CLS_W-1:0] up_ort_ln_cls;
  wire [CS_NUM_UP*IW-1:0] up_ort_ln_idx;
  wire [CS_NUM_UP*96-1:0] up_ort_ln_hdr;
  wire [CS_NUM_UP-1:0] up_ort_ln_bad;
  wire [CS_NUM_UP*IW-1:0] up_ort_ln_bad_idx;
  wire [2*11-1:0] ort_fo_path_count;
  wire [NUM_SLOTS-1:0] cont_ort_walk_en;
  wire [NUM_SLOTS-1:0] cont_ort_walk_ready;
  wire [NUM_SLOTS-1:0] ort_cont_walk_valid;
  wire [NUM_SLOTS*CS_ORT_DS_IDX_W-1:0] ort_cont_walk_idx;
  wire [NUM_SLOTS*HW-1:0] ort_cont_walk_hdr;
  wire [NUM_SLOTS*2-1:0] ort_cont_walk_kind;
  wire [NUM_SLOTS*CS_BCNT_W-1:0] ort_cont_walk_rem;
  wire [NUM_SLOTS-1:0] ort_cont_walk_idle;
  wire [NUM_SLOTS-1:0] ort_cont_empty;
  wire [NUM_SLOTS*CS_ORT_CNT_W-1:0] ort_cont_count;
  wire [NUM_SLOTS-1:0] ort_cont_walk_bad;
  wire ort_fo_walk_bad;
  wire fo_cont_wo_bad;
  wire [NUM_SLOTS:0] ort_err_sbe;
  wire [NUM_SLOTS:0] ort_err_dbe;
  wire [NL*EW-1:0] ort_err_evt;

  // containment
  wire [NL-1:0] cont_ing_inj_valid;
  wire [NL*96-1:0] cont_ing_inj_hdr;
  wire [NL-1:0] cont_ing_inj_track;
  wire [NL-1:0] cont_ing_inj_bad;
  wire [NL-1:0] ing_cont_inj_ready;
  wire [NUM_SLOTS-1:0] cont_egr_drain;
  wire [NUM_SLOTS-1:0] egr_cont_np_valid;
  wire [NUM_SLOTS*HW-1:0] egr_cont_np_hdr;
  wire [NUM_SLOTS-1:0] cont_egr_np_ready;
  wire [NL-1:0] egr_cont_err_valid;
  wire [NL*HW-1:0] egr_cont_err_hdr;
  wire [NL-1:0] egr_cont_err_addr_ok;
  wire [NL-1:0] cont_egr_err_ready;
  wire [NUM_SLOTS-1:0] cont_cfg_contained;
  wire [NUM_SLOTS-1:0] cont_link_disable;
  wire [NUM_SLOTS*CS_SLOT_TRIG_W-1:0] err_cont_trigger;
  wire [NUM_SLOTS-1:0] cont_egr_hold;
  wire [NUM_SLOTS-1:0] egr_cont_idle;
  wire [NUM_SLOTS-1:0] egr_cont_queued;
  wire [CS_CONT_SP_W-1:0] cont_err_sp_evt;

  // per-port status and events
  wire [NL-1:0] dll_dl_active;
  wire [NL-1:0] dll_retrain_req;
  wire [NL-1:0] dll_rply_empty;
  wire [NL*EW-1:0] dll_err_evt;
  wire [NL*EW-1:0] ing_err_evt;
  wire [NL-1:0] ing_err_hlog_valid;
  wire [NL*HW-1:0] ing_err_hlog;
  wire [NL*EW-1:0] egr_err_evt;
  wire [NL-1:0] egr_err_hlog_valid;
  wire [NL*HW-1:0] egr_err_hlog;
  wire [NL*EW-1:0] port_ing_err_evt;
  wire [NL-1:0] port_ing_hlog_valid;
  wire [NL*HW-1:0] port_ing_hlog;
  wire [CS_NUM_UP-1:0] egr_fo_idle;
  wire [NUM_SLOTS-1:0] slot_err_msg_valid;
  wire [NUM_SLOTS*CS_MSG_CODE_W-1:0] slot_err_msg_code;
  wire [NUM_SLOTS*CS_FN_W-1:0] slot_err_msg_fn;
  wire [NUM_SLOTS-1:0] slot_err_msg_fwd;

  // management port
  wire mgmt_ing_valid;
  wire [HW-1:0] mgmt_ing_hdr;
  wire [31:0] mgmt_ing_data;
  wire mgmt_ing_hasdata;
  wire mgmt_ing_ready;
  wire mgmt_egr_valid;
  wire [HW-1:0] mgmt_egr_hdr;
  wire [31:0] mgmt_egr_data;
  wire [31:0] cfg_egr_data_reg;
  wire [31:0] cfg_ing_data_reg;
  wire mgmt_egr_ready;
  wire [EW-1:0] mgmt_ing_err_evt;
  wire mgmt_ing_hlog_valid;
  wire [HW-1:0] mgmt_ing_hlog;
  wire [EW-1:0] mgmt_egr_err_evt;
  wire mgmt_egr_hlog_valid;
  wire [HW-1:0] mgmt_egr_hlog;

  // configuration
  wire [NFN*CS_BRCFG_W-1:0] cfg_br;
  wire [NL-1:0] cfg_ct_en;
  wire [CS_BR_BUS_W-1:0] cfg_int_bus;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bus number is needed here
  wire [CS_RID_W-1:0] cfg_usp_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NL-1:0] cfg_link_dis;
  wire [NL-1:0] cfg_retrain;
  wire [CS_MODE_W-1:0] cfg_fo_mode;
  wire [NUM_SLOTS-1:0] cfg_fo_affinity;
  wire cfg_fo_proceed;
  wire cfg_fo_move;
  wire [CS_FOCMD_SRC_W-1:0] cfg_fo_move_src;
  wire cfg_fo_move_path;
  wire [NUM_SLOTS*CS_SLOT_TRIG_W-1:0] cfg_cont_trig_en;
  wire [NUM_SLOTS-1:0] cfg_cont_ca;
  wire [NUM_SLOTS-1:0] cfg_err_req_trig;
  wire [NUM_SLOTS-1:0] cfg_cont_release;
  wire [NUM_SLOTS-1:0] cfg_cont_quiesce;
  wire [NUM_SLOTS*CS_HP_SET_W-1:0] hp_cfg_set;
  wire [NUM_SLOTS*CS_HP_STATE_W-1:0] hp_cfg_state;
  wire [NUM_SLOTS-1:0] hp_cfg_intx;
  wire [NUM_SLOTS*CS_SLOTCTL_W-1:0] cfg_hp_slot_ctl;
  wire [CS_HP_DEBOUNCE_W-1:0] cfg_hp_debounce;
  wire [NUM_SLOTS*CS_SLOTSTS_W-1:0] cfg_hp_slot_sts;
  wire [NUM_SLOTS-1:0] cfg_hp_ctl_wr;
  wire hp_err_sp_evt;
  wire [NUM_SLOTS-1:0] hp_err_present;
  wire cfg_err_acc_valid;
  wire cfg_err_acc_write;
  wire [CS_FN_W-1:0] cfg_err_acc_fn;
  wire [CS_CFG_DW_W-1:0] cfg_err_acc_dw;
  wire [CS_REG_W-1:0] cfg_err_acc_wdata;
  wire [CS_REG_BE_W-1:0] cfg_err_acc_be;
  wire [CS_REG_W-1:0] err_cfg_rdata;
  wire [NFN*CS_FNCTL_W-1:0] cfg_err_fn_ctl;
  wire [NFN*CS_RID_W-1:0] cfg_err_fn_id;
  wire [NFN*CS_DEVSTS_W-1:0] err_cfg_devsts_set;
  wire [NFN*CS_STSSET_W-1:0] err_cfg_sts_set;
  wire [NFN-1:0] err_cfg_ecrc_chk;
  wire err_cfg_msg_valid;
  wire [HW-1:0] err_cfg_msg_hdr;
  wire cfg_err_msg_ready;
  wire [EW-1:0] cfg_err_evt;
  wire cfg_err_hlog_valid;
  wire [HW-1:0] cfg_err_hlog;
  wire apb_cfg_valid;
  wire apb_cfg_write;
  wire [CS_APB_ADDR_W-1:0] apb_cfg_addr;
  wire [CS_REG_W-1:0] apb_cfg_wdata;
  wire [CS_REG_BE_W-1:0] apb_cfg_strb;
  wire cfg_apb_done;
  wire [CS_REG_W-1:0] cfg_apb_rdata;
  wire cfg_apb_err;

  // failover
  /* verilator lint_off UNUSEDSIGNAL */  // UP0 and UP1 carry no upstream traffic of their own
  wire [NS-1:0] fo_cfg_bind;
  wire [NS-1:0] fo_cfg_held;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the status word carries the move state
  wire fo_cfg_move_busy;
  wire fo_cfg_move_done;
  wire fo_cfg_move_reject;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CS_FOSTS_W-1:0] fo_cfg_status;
  wire [CS_FO_SP_W-1:0] fo_err_sp_evt;

  // failover streams and replay read ports of UP0 and UP1
  wire [CS_NUM_UP-1:0] fo_dll_hold;
  wire [CS_NUM_UP-1:0] fo_dll_rd_start;
  wire [CS_NUM_UP-1:0] fo_dll_rd_ready;
  wire [CS_NUM_UP-1:0] fo_dll_purge;
  wire [CS_NUM_UP-1:0] fo_dll_resume;
  wire [CS_NUM_UP-1:0] fo_dll_free;
  wire [CS_NUM_UP-1:0] up_egr_fo_commit;
  wire [CS_NUM_UP-1:0] up_rx_drained;
  wire [CS_NUM_UP-1:0] up_ing_idle;
  wire [CS_NUM_UP-1:0] up_fo_rd_valid;
  wire [CS_NUM_UP-1:0] up_fo_rd_sop;
  wire [CS_NUM_UP-1:0] up_fo_rd_eop;
  wire [CS_NUM_UP*CS_UP_BITS-1:0] up_fo_rd_data;
  wire [CS_NUM_UP*6-1:0] up_fo_rd_cnt;
  wire [CS_NUM_UP-1:0] up_fo_rd_bad;
  wire [CS_NUM_UP-1:0] up_fo_rd_lost;
  wire [CS_NUM_UP-1:0] up_fo_split;
  wire [CS_NUM_UP-1:0] fo_ing_discard;
  wire [CS_NUM_UP-1:0] up_fo_rd_done;
  wire [CS_NUM_UP*CS_SEQ_W-1:0] up_fo_seq_next;
  wire [CS_NUM_UP*CS_SEQ_W-1:0] up_fo_seq_acked;
  wire [CS_NUM_UP*CS_FO_PEND_W-1:0] up_egr_fo_pend;
  wire [CS_NUM_UP-1:0] up_fo_unacked;
  wire [CS_NUM_UP-1:0] fo_egr_valid;
  wire [CS_NUM_UP-1:0] fo_egr_sop;
  wire [CS_NUM_UP-1:0] fo_egr_eop;
  wire [CS_NUM_UP*CS_UP_BITS-1:0] fo_egr_data;
  wire [CS_NUM_UP*6-1:0] fo_egr_cnt;
  wire [CS_NUM_UP*CS_CLS_W-1:0] fo_egr_cls;
  wire [CS_NUM_UP*CS_DCRED_W-1:0] fo_egr_dcred;
  wire [CS_NUM_UP-1:0] up_egr_fo_ready;
  wire fo_ort_walk_en;
  wire fo_ort_walk_path;
  wire fo_ort_walk_ready;
  wire ort_fo_walk_valid;
  wire [UPW-1:0] ort_fo_walk_idx;
  wire [HW-1:0] ort_fo_walk_hdr;
  wire [1:0] ort_fo_walk_kind;
  wire [CS_BCNT_W-1:0] ort_fo_walk_rem;
  wire ort_fo_walk_idle;
  wire fo_ort_rw_valid;
  wire [UPW-1:0] fo_ort_rw_idx;
  wire fo_ort_rw_path;
  wire [CS_FO_CHK_N*UPW-1:0] fo_ort_chk_idx;
  wire [CS_FO_CHK_N-1:0] ort_fo_chk_live;
  wire [CS_FO_CHK_N*CS_BCNT_W-1:0] ort_fo_chk_rem;
  wire fo_cont_wo_valid;
  wire fo_cont_wo_port;
  wire [HW-1:0] fo_cont_wo_hdr;
  wire [CS_BCNT_W-1:0] fo_cont_wo_rem;
  wire cont_fo_wo_ready;
  wire [NUM_SLOTS*CS_CONTSTS_W-1:0] cont_cfg_status;

  genvar port;
  genvar slot;

  // mac ports
  generate
    for (port = 0; port < NL; port = port + 1) begin : g_port
      localparam integer W = (port < CS_NUM_UP) ? CS_UP_DW : CS_DS_DW;
      localparam integer CW = (port < CS_NUM_UP) ? 6 : 5;
      localparam integer NW = (port < CS_NUM_UP) ? 2 : 1;
      localparam integer WB = (port < CS_NUM_UP) ? 2 * port : port + 2;
      localparam integer SEG = W / CS_SEG_DW;
      localparam integer ENTRIES = (port < CS_NUM_UP) ? CS_DESC_UP_ENTRIES : CS_DESC_DS_ENTRIES;
      localparam integer RPLY_DW = (port < CS_NUM_UP) ? CS_RPLY_UP_DW : CS_RPLY_DS_DW;

      wire mac_rx_valid;
      wire [W*32-1:0] mac_rx_data;
      wire [W-1:0] mac_rx_dw_valid;
      wire [SEG-1:0] mac_rx_sop;
      wire [SEG-1:0] mac_rx_dllp;
      wire [W-1:0] mac_rx_eop;
      wire [W-1:0] mac_rx_edb;
      wire mac_rx_err;
      wire mac_tx_valid;
      wire mac_tx_ready;
      wire [W*32-1:0] mac_tx_data;
      wire [W-1:0] mac_tx_dw_valid;
      wire [SEG-1:0] mac_tx_sop;
      wire [SEG-1:0] mac_tx_dllp;
      wire [W-1:0] mac_tx_eop;
      wire [W-1:0] mac_tx_edb;
      wire mac_link_up;
      wire mac_link_retrain;
      wire mac_dl_down;

      wire dll_ing_valid;
      wire dll_ing_sop;
      wire dll_ing_eop;
      wire [W*32-1:0] dll_ing_data;
      wire [CW-1:0] dll_ing_cnt;
      wire dll_ing_bad;
      wire ing_dll_ready;
      wire egr_dll_valid;
      wire egr_dll_sop;
      wire egr_dll_eop;
      wire [W*32-1:0] egr_dll_data;
      wire [CW-1:0] egr_dll_cnt;
      wire egr_dll_nullify;
      wire dll_egr_ready;
      wire dll_egr_commit;
      wire dll_egr_active;
      /* verilator lint_off UNUSEDSIGNAL */  // read by the failover engine on the upstream ports only
      wire dll_fo_rd_valid;
      wire dll_fo_rd_sop;
      wire dll_fo_rd_eop;
      wire [W*32-1:0] dll_fo_rd_data;
      wire [CW-1:0] dll_fo_rd_cnt;
      wire dll_fo_rd_bad;
      wire dll_fo_rd_lost;
      wire dll_fo_rd_done;
      wire dll_fo_unacked;
      wire dll_fo_split;
      wire [CS_SEQ_W-1:0] dll_fo_seq_next;
      wire [CS_SEQ_W-1:0] dll_fo_seq_acked;
      wire [CS_FO_PEND_W-1:0] egr_fo_pend;
      /* verilator lint_on UNUSEDSIGNAL */

      wire voq_ing_link_ready;
      wire [IW-1:0] voq_ing_link_idx;
      wire ing_voq_link_valid;
      wire [CS_DESC_DATA_W-1:0] ing_voq_link_desc;
      wire [NUM_SLOTS+1:0] ing_voq_link_tmask;
      wire ing_voq_close_valid;
      wire [IW-1:0] ing_voq_close_idx;
      wire [CS_D_CELLS_W-1:0] ing_voq_close_cells;
      wire [CS_D_NCELLS_W-1:0] ing_voq_close_ncell;
      wire ing_voq_close_bad;
      wire [CS_D_DIGEST_W-1:0] ing_voq_close_digest;
      /* verilator lint_off UNUSEDSIGNAL */  // the tracker orders completions of the upstream ingresses only
      wire ing_ort_ln_valid_w;
      /* verilator lint_off UNUSEDSIGNAL */  // a slot ingress parks nothing
      wire ing_ort_lk_retry_w;
      wire ing_ort_lk_final_w;
      wire ing_ort_park_room_w;
      wire [CS_NUM_UP-1:0] ing_park_path_w;
      /* verilator lint_on UNUSEDSIGNAL */
      wire ort_ing_lk_park_w;
      wire ort_ing_lk_path_w;
      wire ort_ing_lk_moved_w;
      wire [CS_NUM_UP-1:0] ort_ing_reuse_valid_w;
      wire [CS_NUM_UP*CS_KEY_W-1:0] ort_ing_reuse_key_w;
      wire [CS_NUM_UP-1:0] fo_park_discard_w;
      /* verilator lint_on UNUSEDSIGNAL */
      wire ing_voq_drop_valid;
      wire voq_ing_drop_ready;
      wire [CS_D_CELLS_W-1:0] ing_voq_drop_cells;
      wire [CS_D_NCELLS_W-1:0] ing_voq_drop_ncell;
      wire [CS_CLS_W-1:0] ing_voq_drop_cls;
      /* verilator lint_off UNUSEDSIGNAL */  // error message events are taken from the slots only
      wire ing_err_msg_valid;
      wire [CS_MSG_CODE_W-1:0] ing_err_msg_code;
      wire [CS_FN_W-1:0] ing_err_msg_fn;
      wire ing_err_msg_fwd;
      /* verilator lint_on UNUSEDSIGNAL */
      /* verilator lint_off UNUSEDSIGNAL */  // only the management ingress takes configuration-space tlps
      wire ing_cfg_ready_unused;
      /* verilator lint_on UNUSEDSIGNAL */
      wire egr_idle;
      wire [NS*CS_NUM_CLS-1:0] egr_cand_held;
      /* verilator lint_off UNUSEDSIGNAL */  // configuration hand-off exists on the management egress only, the failover stream on the upstream ones
      wire egr_cfg_valid_unused;
      wire [HW-1:0] egr_cfg_hdr_unused;
      wire [31:0] egr_cfg_data_unused;
      wire egr_fo_ready;
      wire egr_fo_commit;
      wire dll_rx_drained;
      /* verilator lint_on UNUSEDSIGNAL */
      wire ing_idle;
      wire dll_link_down_req;
      wire fo_hold_w;
      wire fo_rd_start_w;
      wire fo_rd_ready_w;
      wire fo_purge_w;
      wire fo_resume_w;
      wire fo_free_w;
      wire fo_discard_w;
      wire fo_egr_valid_w;
      wire fo_egr_sop_w;
      wire fo_egr_eop_w;
      wire [W*32-1:0] fo_egr_data_w;
      wire [CW-1:0] fo_egr_cnt_w;
      wire [CS_CLS_W-1:0] fo_egr_cls_w;
      wire [CS_DCRED_W-1:0] fo_egr_dcred_w;
      wire [NW-1:0] voq_free_valid;
      wire [NW*CS_CELL_W-1:0] voq_free_cell;
      wire [NW*CS_CLS_W-1:0] voq_free_cls;
      /* verilator lint_off UNUSEDSIGNAL */  // upstream egresses never drain
      wire egr_cont_np_valid_w;
      wire [HW-1:0] egr_cont_np_hdr_w;
      /* verilator lint_on UNUSEDSIGNAL */

      // top-level port slices
      if (port < CS_NUM_UP) begin : g_up
        assign fo_hold_w = fo_dll_hold[port];
        assign fo_rd_start_w = fo_dll_rd_start[port];
        assign fo_rd_ready_w = fo_dll_rd_ready[port];
        assign fo_purge_w = fo_dll_purge[port];
        assign fo_resume_w = fo_dll_resume[port];
        assign fo_free_w = fo_dll_free[port];
        assign fo_discard_w = fo_ing_discard[port];
        assign up_fo_rd_lost[port] = dll_fo_rd_lost;
        assign up_fo_split[port] = dll_fo_split;
        assign up_egr_fo_commit[port] = egr_fo_commit;
        assign up_ort_ln_valid[port] = ing_ort_ln_valid_w;
        assign up_ort_lk_retry[port] = ing_ort_lk_retry_w;
        assign up_ort_lk_final[port] = ing_ort_lk_final_w;
        assign up_ort_park_room[port] = ing_ort_park_room_w;
        assign ort_ing_lk_park_w = ort_up_lk_park[port];
        assign ort_ing_lk_path_w = ort_up_lk_path[port];
        assign ort_ing_lk_moved_w = ort_up_lk_moved[port];
        assign ort_ing_reuse_valid_w = ort_up_reuse_valid;
        assign ort_ing_reuse_key_w = ort_up_reuse_key;
        assign fo_park_discard_w = fo_ing_discard;
        assign up_park_path[port*CS_NUM_UP+:CS_NUM_UP] = ing_park_path_w;
        assign up_ort_ln_taken[port] = ing_voq_link_valid;
        assign up_ort_ln_cls[port*CS_CLS_W+:CS_CLS_W] = ing_voq_link_desc[CS_D_CLS_LSB+:CS_CLS_W];
        assign up_ort_ln_idx[port*IW+:IW] = voq_ing_link_idx;
        assign up_ort_ln_hdr[port*96+:96] = ing_voq_link_desc[CS_D_HDR_LSB+:96];
        assign up_ort_ln_bad[port] = ing_voq_close_valid && ing_voq_close_bad;
        assign up_ort_ln_bad_idx[port*IW+:IW] = ing_voq_close_idx;
        assign up_rx_drained[port] = dll_rx_drained;
        // parts parked at the other upstream ingress whose reads are
        // tracked on this path hold this path's drain as well
        assign up_ing_idle[port] = ing_idle && !up_park_path[(1-port)*CS_NUM_UP+port];
        assign up_fo_rd_valid[port] = dll_fo_rd_valid;
        assign up_fo_rd_sop[port] = dll_fo_rd_sop;
        assign up_fo_rd_eop[port] = dll_fo_rd_eop;
        assign up_fo_rd_data[port*CS_UP_BITS+:CS_UP_BITS] = dll_fo_rd_data;
        assign up_fo_rd_cnt[port*6+:6] = dll_fo_rd_cnt;
        assign up_fo_rd_bad[port] = dll_fo_rd_bad;
        assign up_fo_rd_done[port] = dll_fo_rd_done;
        assign up_fo_unacked[port] = dll_fo_unacked;
        assign up_fo_seq_next[port*CS_SEQ_W+:CS_SEQ_W] = dll_fo_seq_next;
        assign up_fo_seq_acked[port*CS_SEQ_W+:CS_SEQ_W] = dll_fo_seq_acked;
        assign up_egr_fo_pend[port*CS_FO_PEND_W+:CS_FO_PEND_W] = egr_fo_pend;
        assign fo_egr_valid_w = fo_egr_valid[port];
        assign fo_egr_sop_w = fo_egr_sop[port];
        assign fo_egr_eop_w = fo_egr_eop[port];
        assign fo_egr_data_w = fo_egr_data[port*CS_UP_BITS+:CS_UP_BITS];
        assign fo_egr_cnt_w = fo_egr_cnt[port*6+:6];
        assign fo_egr_cls_w = fo_egr_cls[port*CS_CLS_W+:CS_CLS_W];
        assign fo_egr_dcred_w = fo_egr_dcred[port*CS_DCRED_W+:CS_DCRED_W];
        assign up_egr_fo_ready[port] = egr_fo_ready;
        assign mac_rx_valid = up_rx_valid[port];
        assign mac_rx_data = up_rx_data[port*CS_UP_BITS+:CS_UP_BITS];
        assign mac_rx_dw_valid = up_rx_dw_valid[port*CS_UP_DW+:CS_UP_DW];
        assign mac_rx_sop = up_rx_sop[port*CS_UP_SEG+:CS_UP_SEG];
        assign mac_rx_dllp = up_rx_dllp[port*CS_UP_SEG+:CS_UP_SEG];
        assign mac_rx_eop = up_rx_eop[port*CS_UP_DW+:CS_UP_DW];
        assign mac_rx_edb = up_rx_edb[port*CS_UP_DW+:CS_UP_DW];
        assign mac_rx_err = up_rx_err[port];
        assign mac_tx_ready = up_tx_ready[port];
        assign mac_link_up = up_link_up[port] & sb_init_done;
        assign mac_link_retrain = up_link_retrain[port];
        assign up_tx_valid[port] = mac_tx_valid;
        assign up_tx_data[port*CS_UP_BITS+:CS_UP_BITS] = mac_tx_data;
        assign up_tx_dw_valid[port*CS_UP_DW+:CS_UP_DW] = mac_tx_dw_valid;
        assign up_tx_sop[port*CS_UP_SEG+:CS_UP_SEG] = mac_tx_sop;
        assign up_tx_dllp[port*CS_UP_SEG+:CS_UP_SEG] = mac_tx_dllp;
        assign up_tx_eop[port*CS_UP_DW+:CS_UP_DW] = mac_tx_eop;
        assign up_tx_edb[port*CS_UP_DW+:CS_UP_DW] = mac_tx_edb;
        assign up_dl_down[port] = mac_dl_down;
        assign up_retrain_req[port] = dll_retrain_req[port] | cfg_retrain[port];
        assign up_link_disable[port] = cfg_link_dis[port] | dll_link_down_req;
      end else begin : g_ds
        localparam integer SLOT = port - CS_PORT_DS0;
        assign fo_hold_w = 1'b0;
        assign fo_rd_start_w = 1'b0;
        assign fo_rd_ready_w = 1'b0;
        assign fo_purge_w = 1'b0;
        assign fo_resume_w = 1'b0;
        assign fo_free_w = 1'b0;
        assign fo_discard_w = 1'b0;
        assign ort_ing_lk_park_w = 1'b0;
        assign ort_ing_lk_path_w = 1'b0;
        assign ort_ing_lk_moved_w = 1'b0;
        assign ort_ing_reuse_valid_w = {CS_NUM_UP{1'b0}};
        assign ort_ing_reuse_key_w = {CS_NUM_UP * CS_KEY_W{1'b0}};
        assign fo_park_discard_w = {CS_NUM_UP{1'b0}};
        assign fo_egr_valid_w = 1'b0;
        assign fo_egr_sop_w = 1'b0;
        assign fo_egr_eop_w = 1'b0;
        assign fo_egr_data_w = {W * 32{1'b0}};
        assign fo_egr_cnt_w = {CW{1'b0}};
        assign fo_egr_cls_w = {CS_CLS_W{1'b0}};
        assign fo_egr_dcred_w = {CS_DCRED_W{1'b0}};
        assign mac_rx_valid = ds_rx_valid[SLOT];
        assign mac_rx_data = ds_rx_data[SLOT*CS_DS_BITS+:CS_DS_BITS];
        assign mac_rx_dw_valid = ds_rx_dw_valid[SLOT*CS_DS_DW+:CS_DS_DW];
        assign mac_rx_sop = ds_rx_sop[SLOT*CS_DS_SEG+:CS_DS_SEG];
        assign mac_rx_dllp = ds_rx_dllp[SLOT*CS_DS_SEG+:CS_DS_SEG];
        assign mac_rx_eop = ds_rx_eop[SLOT*CS_DS_DW+:CS_DS_DW];
        assign mac_rx_edb = ds_rx_edb[SLOT*CS_DS_DW+:CS_DS_DW];
        assign mac_rx_err = ds_rx_err[SLOT];
        assign mac_tx_ready = ds_tx_ready[SLOT];
        assign mac_link_up = ds_link_up[SLOT] & sb_init_done & !cont_link_disable[SLOT];
        assign mac_link_retrain = ds_link_retrain[SLOT];
        assign ds_tx_valid[SLOT] = mac_tx_valid;
        assign ds_tx_data[SLOT*CS_DS_BITS+:CS_DS_BITS] = mac_tx_data;
        assign ds_tx_dw_valid[SLOT*CS_DS_DW+:CS_DS_DW] = mac_tx_dw_valid;
        assign ds_tx_sop[SLOT*CS_DS_SEG+:CS_DS_SEG] = mac_tx_sop;
        assign ds_tx_dllp[SLOT*CS_DS_SEG+:CS_DS_SEG] = mac_tx_dllp;
        assign ds_tx_eop[SLOT*CS_DS_DW+:CS_DS_DW] = mac_tx_eop;
        assign ds_tx_edb[SLOT*CS_DS_DW+:CS_DS_DW] = mac_tx_edb;
        assign ds_dl_down[SLOT] = mac_dl_down;
        assign ds_retrain_req[SLOT] = dll_retrain_req[port] | cfg_retrain[port];
        assign ds_link_disable[SLOT] = cfg_link_dis[port] | cont_link_disable[SLOT] | dll_link_down_req;
      end

      // data link layer, max payload size of the port's own bridge
      localparam integer OWN_BR = (port < CS_PORT_DS0) ? 0 : 1 + port - CS_PORT_DS0;
      wire [CS_BR_MPS_W-1:0] dll_mps = cfg_br[OWN_BR*CS_BRCFG_W+CS_BR_MPS_LSB+:CS_BR_MPS_W];

      cs_dll #(
          .W    (W),
          .IS_UP(port < CS_NUM_UP ? 1 : 0),
          .RB_DW(RPLY_DW)
      ) u_dll (
          .clk               (clk),
          .rst_n             (core_rst_n),
          .rx_valid          (mac_rx_valid),
          .rx_data           (mac_rx_data),
          .rx_dw_valid       (mac_rx_dw_valid),
          .rx_sop            (mac_rx_sop),
          .rx_dllp           (mac_rx_dllp),
          .rx_eop            (mac_rx_eop),
          .rx_edb            (mac_rx_edb),
          .rx_err            (mac_rx_err),
          .link_retrain      (mac_link_retrain),
          .tx_valid          (mac_tx_valid),
          .tx_ready          (mac_tx_ready),
          .tx_data           (mac_tx_data),
          .tx_dw_valid       (mac_tx_dw_valid),
          .tx_sop            (mac_tx_sop),
          .tx_dllp           (mac_tx_dllp),
          .tx_eop            (mac_tx_eop),
          .tx_edb            (mac_tx_edb),
          .link_up           (mac_link_up),
          .dl_down           (mac_dl_down),
          .retrain_req       (dll_retrain_req[port]),
          .dll_ing_valid     (dll_ing_valid),
          .dll_ing_sop       (dll_ing_sop),
          .dll_ing_eop       (dll_ing_eop),
          .dll_ing_data      (dll_ing_data),
          .dll_ing_cnt       (dll_ing_cnt),
          .dll_ing_bad       (dll_ing_bad),
          .ing_dll_ready     (ing_dll_ready),
          .egr_dll_valid     (egr_dll_valid),
          .egr_dll_sop       (egr_dll_sop),
          .egr_dll_eop       (egr_dll_eop),
          .egr_dll_data      (egr_dll_data),
          .egr_dll_cnt       (egr_dll_cnt),
          .egr_dll_nullify   (egr_dll_nullify),
          .dll_egr_ready     (dll_egr_ready),
          .dll_egr_commit    (dll_egr_commit),
          .dll_egr_active    (dll_egr_active),
          .dll_cred_fc_valid (dll_cred_fc_valid[port]),
          .dll_cred_fc_init  (dll_cred_fc_init[port]),
          .dll_cred_fc_cls   (dll_cred_fc_cls[2*port+:2]),
          .dll_cred_fc_hdr   (dll_cred_fc_hdr[8*port+:8]),
          .dll_cred_fc_data  (dll_cred_fc_data[12*port+:12]),
          .dll_cred_dl_active(dll_cred_dl_active[port]),
          .cred_dll_adv_hdr  (cred_dll_adv_hdr[24*port+:24]),
          .cred_dll_adv_data (cred_dll_adv_data[36*port+:36]),
          .cred_dll_upd_req  (cred_dll_upd_req[3*port+:3]),
          .fo_dll_hold       (fo_hold_w),
          .fo_dll_rd_start   (fo_rd_start_w),
          .dll_fo_rd_valid   (dll_fo_rd_valid),
          .dll_fo_rd_sop     (dll_fo_rd_sop),
          .dll_fo_rd_eop     (dll_fo_rd_eop),
          .dll_fo_rd_data    (dll_fo_rd_data),
          .dll_fo_rd_cnt     (dll_fo_rd_cnt),
          .dll_fo_rd_bad     (dll_fo_rd_bad),
          .dll_fo_rd_lost    (dll_fo_rd_lost),
          .fo_dll_rd_ready   (fo_rd_ready_w),
          .dll_fo_rd_done    (dll_fo_rd_done),
          .fo_dll_purge      (fo_purge_w),
          .fo_dll_resume     (fo_resume_w),
          .fo_dll_free       (fo_free_w),
          .dll_fo_unacked    (dll_fo_unacked),
          .dll_fo_split      (dll_fo_split),
          .dll_rply_empty    (dll_rply_empty[port]),
          .dll_fo_seq_next   (dll_fo_seq_next),
          .dll_fo_seq_acked  (dll_fo_seq_acked),
          .dll_rx_drained    (dll_rx_drained),
          .dll_link_down_req (dll_link_down_req),
          .cfg_dll_mps       (dll_mps),
          .dll_err_evt       (dll_err_evt[EW*port+:EW])
      );

      assign dll_dl_active[port] = dll_egr_active;

      // ingress
      cs_ing #(
          .NUM_SLOTS(NUM_SLOTS),
          .PORT     (port)
      ) u_ing (
          .clk                 (clk),
          .rst_n               (core_rst_n),
          .dll_ing_valid       (dll_ing_valid),
          .dll_ing_sop         (dll_ing_sop),
          .dll_ing_eop         (dll_ing_eop),
          .dll_ing_data        (dll_ing_data),
          .dll_ing_cnt         (dll_ing_cnt),
          .dll_ing_bad         (dll_ing_bad),
          .ing_dll_ready       (ing_dll_ready),
          .dll_ing_dl_up       (dll_dl_active[NL-1:CS_PORT_DS0]),
          .ing_sb_wr_req       (ing_sb_wr_req[WB+:NW]),
          .ing_sb_wr_cls       (ing_sb_wr_cls[WB*CS_CLS_W+:NW*CS_CLS_W]),
          .ing_sb_wr_excl      (ing_sb_wr_excl[WB*CS_SB_BANKS+:NW*CS_SB_BANKS]),
          .sb_ing_wr_gnt       (sb_ing_wr_gnt[WB+:NW]),
          .sb_ing_wr_cell      (sb_ing_wr_cell[WB*CS_CELL_W+:NW*CS_CELL_W]),
          .ing_sb_wr_data      (ing_sb_wr_data[WB*CS_CELL_BITS+:NW*CS_CELL_BITS]),
          .ing_sb_wr_par       (ing_sb_wr_par[WB*CS_CELL_PAR_W+:NW*CS_CELL_PAR_W]),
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
          .ing_ct              (ing_xb_ct[port*CS_CT_W+:CS_CT_W]),
          .ing_ort_lk_valid    (ing_ort_lk_valid[port]),
          .ing_ort_lk_hdr      (ing_ort_lk_hdr[96*port+:96]),
          .ing_ort_lk_tbl      (ing_ort_lk_tbl[4*port+:4]),
          .ing_ort_lk_upalso   (ing_ort_lk_upalso[port]),
          .ing_ort_lk_retry    (ing_ort_lk_retry_w),
          .ing_ort_lk_final    (ing_ort_lk_final_w),
          .ing_ort_park_room   (ing_ort_park_room_w),
          .ort_ing_lk_done     (ort_ing_lk_done[port]),
          .ort_ing_lk_hit      (ort_ing_lk_hit[port]),
          .ort_ing_lk_wait     (ort_ing_lk_wait[port]),
          .ort_ing_lk_park     (ort_ing_lk_park_w),
          .ort_ing_lk_path     (ort_ing_lk_path_w),
          .ort_ing_lk_moved    (ort_ing_lk_moved_w),
          .ort_ing_lk_tbl      (ort_ing_lk_tbl[4*port+:4]),
          .ort_ing_lk_idx      (ort_ing_lk_idx[UPW*port+:UPW]),
          .ort_ing_lk_last     (ort_ing_lk_last[port]),
          .ort_ing_cl_void     (ort_ing_cl_void[port]),
          .ort_ing_reuse_valid (ort_ing_reuse_valid_w),
          .ort_ing_reuse_key   (ort_ing_reuse_key_w),
          .ing_ort_cl_valid    (ing_ort_cl_valid[port]),
          .ing_ort_cl_tbl      (ing_ort_cl_tbl[4*port+:4]),
          .ing_ort_cl_idx      (ing_ort_cl_idx[UPW*port+:UPW]),
          .ing_ort_cl_good     (ing_ort_cl_good[port]),
          .ing_ort_ln_valid    (ing_ort_ln_valid_w),
          .cont_ing_inj_valid  (cont_ing_inj_valid[port]),
          .cont_ing_inj_hdr    (cont_ing_inj_hdr[96*port+:96]),
          .cont_ing_inj_track  (cont_ing_inj_track[port]),
          .ing_cont_inj_ready  (ing_cont_inj_ready[port]),
          .cont_contained      (cont_cfg_contained),
          .cfg_slot_ca         (cfg_cont_ca),
          .cfg_ing_valid       (1'b0),
          .cfg_ing_hdr         ({HW{1'b0}}),
          .cfg_ing_data        (32'd0),
          .cfg_ing_hasdata     (1'b0),
          .ing_cfg_ready       (ing_cfg_ready_unused),
          .cfg_br              (cfg_br),
          .cfg_ct_en           (cfg_ct_en[port]),
          .cred_ing_lim_valid  (cred_ing_lim_valid[port]),
          .cred_ing_lim_hdr    (cred_ing_lim_hdr[24*port+:24]),
          .cred_ing_lim_data   (cred_ing_lim_data[36*port+:36]),
          .cred_ing_inf_hdr    (cred_ing_inf_hdr[3*port+:3]),
          .cred_ing_inf_data   (cred_ing_inf_data[3*port+:3]),
          .cred_ing_rx_clr     (cred_ing_rx_clr[port]),
          .ing_cred_rx_valid   (ing_cred_rx_valid[port]),
          .ing_cred_rx_cls     (ing_cred_rx_cls[2*port+:2]),
          .ing_cred_rx_data    (ing_cred_rx_data[6*port+:6]),
          .ing_cred_ret_valid  (ing_cred_ret_valid[port]),
          .ing_cred_ret_cls    (ing_cred_ret_cls[2*port+:2]),
          .ing_cred_ret_data   (ing_cred_ret_data[12*port+:12]),
          .ing_cred_ret_held   (ing_cred_ret_held[port]),
          .ing_err_evt         (ing_err_evt[EW*port+:EW]),
          .ing_err_hlog_valid  (ing_err_hlog_valid[port]),
          .ing_err_hlog        (ing_err_hlog[HW*port+:HW]),
          .ing_err_msg_valid   (ing_err_msg_valid),
          .ing_err_msg_code    (ing_err_msg_code),
          .ing_err_msg_fn      (ing_err_msg_fn),
          .ing_err_msg_fwd     (ing_err_msg_fwd),
          .ing_idle            (ing_idle),
          .fo_ing_discard      (fo_discard_w),
          .fo_ing_park_discard (fo_park_discard_w),
          .ing_fo_park_path    (ing_park_path_w)
      );
      assign ing_cred_idle[port] = ing_idle;
      assign dll_cred_rx_start[port] = dll_ing_valid && ing_dll_ready && dll_ing_sop;
      assign dll_cred_rx_drained[port] = dll_rx_drained;

      // ordering queues
      cs_voq #(
          .NUM_SLOTS(NUM_SLOTS),
          .ENTRIES  (ENTRIES),
          .NUM_FREE (NW)
      ) u_voq (
          .clk                 (clk),
          .rst_n               (core_rst_n),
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
          .voq_xb_cand         (voq_xb_cand[port*NQ+:NQ]),
          .voq_xb_cand_dcred   (voq_xb_cand_dcred[port*NQ*CS_DCRED_W+:NQ*CS_DCRED_W]),
          .xb_voq_req_valid    (xb_voq_req_valid[port]),
          .xb_voq_req_tgt      (xb_voq_req_tgt[port*CS_TGT_W+:CS_TGT_W]),
          .xb_voq_req_cls      (xb_voq_req_cls[port*CS_CLS_W+:CS_CLS_W]),
          .voq_xb_ans_valid    (voq_xb_ans_valid[port]),
          .voq_xb_ans_acc      (voq_xb_ans_acc[port]),
          .voq_xb_ans_desc     (voq_xb_ans_desc[port*CS_DESC_DATA_W+:CS_DESC_DATA_W]),
          .voq_xb_ans_idx      (voq_xb_ans_idx[port*IW+:IW]),
          .voq_xb_ans_uncorr   (voq_xb_ans_uncorr[port]),
          .voq_xb_bc_offer     (voq_xb_bc_offer[port*NT+:NT]),
          .xb_voq_bc_req       (xb_voq_bc_req[port*NT+:NT]),
          .voq_xb_bc_acc       (voq_xb_bc_acc[port*NT+:NT]),
          .voq_xb_bc_idx       (voq_xb_bc_idx[port*IW+:IW]),
          .voq_xb_bc_desc      (voq_xb_bc_desc[port*CS_DESC_DATA_W+:CS_DESC_DATA_W]),
          .xb_voq_commit_valid (xb_voq_commit_valid[port*NS+:NS]),
          .xb_voq_commit_idx   (xb_voq_commit_idx[port*NS*IW+:NS*IW]),
          .xb_voq_commit_drop  (xb_voq_commit_drop[port*NS+:NS]),
          .xb_voq_rb_valid     (xb_voq_rb_valid[port*NS+:NS]),
          .xb_voq_rb_cls       (xb_voq_rb_cls[port*NS*CS_CLS_W+:NS*CS_CLS_W]),
          .xb_voq_rb_idx       (xb_voq_rb_idx[port*NS*IW+:NS*IW]),
          .voq_sb_free_valid   (voq_free_valid),
          .voq_sb_free_cell    (voq_free_cell),
          .voq_sb_free_cls     (voq_free_cls),
          .voq_cred_ret_valid  (voq_cred_ret_valid[port]),
          .voq_cred_ret_cls    (voq_cred_ret_cls[2*port+:2]),
          .voq_cred_ret_data   (voq_cred_ret_data[6*port+:6]),
          .voq_err_evt         (voq_err_evt[EW*port+:EW])
      );

      assign voq_sb_free_valid[WB+:NW] = voq_free_valid;
      assign voq_sb_free_cell[WB*CS_CELL_W+:NW*CS_CELL_W] = voq_free_cell;
      assign voq_sb_free_cls[WB*CS_CLS_W+:NW*CS_CLS_W] = voq_free_cls;

      // egress
      cs_egr #(
          .NUM_SLOTS(NUM_SLOTS),
          .PORT     (port)
      ) u_egr (
          .clk(clk),
          .rst_n(core_rst_n),
          .xb_egr_cand(xb_egr_cand[port*NS*CS_NUM_CLS+:NS*CS_NUM_CLS] & ~egr_cand_held),
          .xb_egr_cand_dcred  (xb_egr_cand_dcred[port*NS*CS_NUM_CLS*CS_DCRED_W+:NS*CS_NUM_CLS*CS_DCRED_W]),
          .egr_xb_req_valid(egr_xb_req_valid[port]),
          .egr_xb_req_src(egr_xb_req_src[port*SW+:SW]),
          .egr_xb_req_cls(egr_xb_req_cls[port*CS_CLS_W+:CS_CLS_W]),
          .xb_egr_req_done(xb_egr_req_done[port]),
          .xb_egr_req_acc(xb_egr_req_acc[port]),
          .xb_egr_desc_valid(xb_egr_desc_valid[port]),
          .xb_egr_desc(xb_egr_desc[port*CS_DESC_DATA_W+:CS_DESC_DATA_W]),
          .xb_egr_desc_src(xb_egr_desc_src[port*SW+:SW]),
          .xb_egr_desc_idx(xb_egr_desc_idx[port*IW+:IW]),
          .xb_egr_desc_uncorr(xb_egr_desc_uncorr[port]),
          .xb_egr_ct(xb_egr_ct),
          .egr_xb_commit_valid(egr_xb_commit_valid[port]),
          .egr_xb_commit_src(egr_xb_commit_src[port*SW+:SW]),
          .egr_xb_commit_idx(egr_xb_commit_idx[port*IW+:IW]),
          .egr_xb_commit_drop(egr_xb_commit_drop[port]),
          .egr_xb_rb_valid(egr_xb_rb_valid[port]),
          .egr_xb_rb_src(egr_xb_rb_src[port*SW+:SW]),
          .egr_xb_rb_cls(egr_xb_rb_cls[port*CS_CLS_W+:CS_CLS_W]),
          .egr_xb_rb_idx(egr_xb_rb_idx[port*IW+:IW]),
          .egr_sb_rd_req(egr_sb_rd_req[WB+:NW]),
          .egr_sb_rd_cell(egr_sb_rd_cell[WB*CS_CELL_W+:NW*CS_CELL_W]),
          .sb_egr_rd_gnt(sb_egr_rd_gnt[WB+:NW]),
          .sb_egr_rd_valid(sb_egr_rd_valid[WB+:NW]),
          .sb_egr_rd_data(sb_egr_rd_data[WB*CS_CELL_BITS+:NW*CS_CELL_BITS]),
          .sb_egr_rd_par(sb_egr_rd_par[WB*CS_CELL_PAR_W+:NW*CS_CELL_PAR_W]),
          .sb_egr_rd_uncorr(sb_egr_rd_uncorr[WB+:NW]),
          .egr_dll_valid(egr_dll_valid),
          .egr_dll_sop(egr_dll_sop),
          .egr_dll_eop(egr_dll_eop),
          .egr_dll_data(egr_dll_data),
          .egr_dll_cnt(egr_dll_cnt),
          .egr_dll_nullify(egr_dll_nullify),
          .dll_egr_ready(dll_egr_ready),
          .dll_egr_commit(dll_egr_commit),
          .dll_egr_active(dll_egr_active),
          .fo_egr_valid(fo_egr_valid_w),
          .fo_egr_sop(fo_egr_sop_w),
          .fo_egr_eop(fo_egr_eop_w),
          .fo_egr_data(fo_egr_data_w),
          .fo_egr_cnt(fo_egr_cnt_w),
          .fo_egr_cls(fo_egr_cls_w),
          .fo_egr_dcred(fo_egr_dcred_w),
          .egr_fo_ready(egr_fo_ready),
          .egr_fo_commit(egr_fo_commit),
          .cred_egr_hdr_avail(cred_egr_hdr_avail[24*port+:24]),
          .cred_egr_data_avail(cred_egr_data_avail[36*port+:36]),
          .egr_cred_take_valid(egr_cred_take_valid[port]),
          .egr_cred_take_cls(egr_cred_take_cls[2*port+:2]),
          .egr_cred_take_data(egr_cred_take_data[12*port+:12]),
          .egr_cred_give_valid(egr_cred_give_valid[port]),
          .egr_cred_give_cls(egr_cred_give_cls[2*port+:2]),
          .egr_cred_give_hdr(egr_cred_give_hdr[8*port+:8]),
          .egr_cred_give_data(egr_cred_give_data[12*port+:12]),
          .ort_egr_rsv_idx(ort_egr_rsv_idx[UPW*port+:UPW]),
          .ort_egr_rsv_next(ort_egr_rsv_next[UPW*port+:UPW]),
          .ort_egr_rsv_avail(ort_egr_rsv_avail[CS_ORT_OFFER_W*port+:CS_ORT_OFFER_W]),
          .egr_ort_rsv_valid(egr_ort_rsv_valid[port]),
          .egr_ort_key_valid(egr_ort_key_valid[port]),
          .egr_ort_key_idx(egr_ort_key_idx[UPW*port+:UPW]),
          .egr_ort_key_hdr(egr_ort_key_hdr[HW*port+:HW]),
          .egr_ort_free_valid(egr_ort_free_valid[port]),
          .egr_ort_free_idx(egr_ort_free_idx[UPW*port+:UPW]),
          .egr_ort_qk_valid(egr_ort_qk_valid[port]),
          .egr_ort_qk_key(egr_ort_qk_key[CS_KEY_W*port+:CS_KEY_W]),
          .egr_ort_qk_new(egr_ort_qk_new[port]),
          .egr_ort_qk_idx(egr_ort_qk_idx[UPW*port+:UPW]),
          .ort_egr_qk_hold(ort_egr_qk_hold[port]),
          .cont_egr_drain(port < CS_NUM_UP ? 1'b0 : cont_egr_drain[port-CS_PORT_DS0]),
          .egr_cont_np_valid(egr_cont_np_valid_w),
          .egr_cont_np_hdr(egr_cont_np_hdr_w),
          .cont_egr_np_ready(port < CS_NUM_UP ? 1'b1 : cont_egr_np_ready[port-CS_PORT_DS0]),
          .egr_cont_err_valid(egr_cont_err_valid[port]),
          .egr_cont_err_hdr(egr_cont_err_hdr[HW*port+:HW]),
          .egr_cont_err_addr_ok(egr_cont_err_addr_ok[port]),
          .cont_egr_err_ready(cont_egr_err_ready[port]),
          .egr_cfg_valid(egr_cfg_valid_unused),
          .egr_cfg_hdr(egr_cfg_hdr_unused),
          .egr_cfg_data(egr_cfg_data_unused),
          .cfg_egr_ready(1'b0),
          .egr_err_evt(egr_err_evt[EW*port+:EW]),
          .egr_err_hlog_valid(egr_err_hlog_valid[port]),
          .egr_err_hlog(egr_err_hlog[HW*port+:HW]),
          .egr_fo_idle(egr_idle),
          .egr_fo_pend(egr_fo_pend)
      );

      if (port < CS_NUM_UP) begin : g_up_idle
        assign egr_fo_idle[port] = egr_idle;
      end

      // a quiescing slot takes no new posted or non-posted request
      if (port >= CS_PORT_DS0) begin : g_quiesce
        assign egr_cont_idle[port-CS_PORT_DS0] = egr_idle;
        assign egr_cont_queued[port-CS_PORT_DS0] = |xb_egr_cand[port*NS*CS_NUM_CLS+:NS*CS_NUM_CLS];
        assign slot_err_msg_valid[port-CS_PORT_DS0] = ing_err_msg_valid;
        assign slot_err_msg_code[(port-CS_PORT_DS0)*CS_MSG_CODE_W+:CS_MSG_CODE_W] = ing_err_msg_code;
        assign slot_err_msg_fn[(port-CS_PORT_DS0)*CS_FN_W+:CS_FN_W] = ing_err_msg_fn;
        assign slot_err_msg_fwd[port-CS_PORT_DS0] = ing_err_msg_fwd;
        assign egr_cand_held = {NS{1'b0, cont_egr_hold[port-CS_PORT_DS0], cont_egr_hold[port-CS_PORT_DS0]}};
      end else begin : g_no_quiesce
        assign egr_cand_held = {NS * CS_NUM_CLS{1'b0}};
      end

      if (port >= CS_PORT_DS0) begin : g_drain
        assign egr_cont_np_valid[port-CS_PORT_DS0] = egr_cont_np_valid_w;
        assign egr_cont_np_hdr[(port-CS_PORT_DS0)*HW+:HW] = egr_cont_np_hdr_w;
      end

      // events of the port's ingress, stale completions included, and of a
      // slot's own descriptor store, which belong to the slot's bridge
      // the header of an uncorrectable descriptor comes with its answer
      if (port >= CS_PORT_DS0) begin : g_slot_evt
        wire voq_hlog_valid = voq_xb_ans_valid[port] && voq_xb_ans_uncorr[port];

        assign port_ing_err_evt[EW*port+:EW] = ing_err_evt[EW*port+:EW] | voq_err_evt[EW*port+:EW];
        assign port_ing_hlog_valid[port] = ing_err_hlog_valid[port] || voq_hlog_valid;
        assign port_ing_hlog[HW*port+:HW] = ing_err_hlog_valid[port] ?
            ing_err_hlog[HW*port+:HW] : voq_xb_ans_desc[CS_DESC_DATA_W*port+:HW];
      end else begin : g_up_evt
        assign port_ing_err_evt[EW*port+:EW] = ing_err_evt[EW*port+:EW];
        assign port_ing_hlog_valid[port] = ing_err_hlog_valid[port];
        assign port_ing_hlog[HW*port+:HW] = ing_err_hlog[HW*port+:HW];
      end
    end
  endgenerate


  // management port: ingress from the configuration space, egress into it
  // the management port has no data link layer, cells or tracker, the failover
  // sequence that reads the walk and replay ports is not built, and error
  // counters are kept by cs_err from events, so those outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  wire mgmt_voq_link_ready;
  wire [IW-1:0] mgmt_voq_link_idx;
  wire mgmt_link_valid;
  wire [CS_DESC_DATA_W-1:0] mgmt_link_desc;
  wire [NUM_SLOTS+1:0] mgmt_link_tmask;
  wire mgmt_close_valid;
  wire [IW-1:0] mgmt_close_idx;
  wire [CS_D_CELLS_W-1:0] mgmt_close_cells;
  wire [CS_D_NCELLS_W-1:0] mgmt_close_ncell;
  wire mgmt_close_bad;
  wire [CS_D_DIGEST_W-1:0] mgmt_close_digest;
  wire mgmt_drop_valid;
  wire mgmt_drop_ready;
  wire [CS_D_CELLS_W-1:0] mgmt_drop_cells;
  wire [CS_D_NCELLS_W-1:0] mgmt_drop_ncell;
  wire [CS_CLS_W-1:0] mgmt_drop_cls;
  wire mgmt_lk_valid;
  wire mgmt_lk_done_q;

  cs_ing #(
      .NUM_SLOTS(NUM_SLOTS),
      .PORT     (MGMT)
  ) u_mgmt_ing (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .dll_ing_valid       (1'b0),
      .dll_ing_sop         (1'b0),
      .dll_ing_eop         (1'b0),
      .dll_ing_data        ({CS_DS_BITS{1'b0}}),
      .dll_ing_cnt         (5'd0),
      .dll_ing_bad         (1'b0),
      .ing_dll_ready       (),
      .dll_ing_dl_up       (dll_dl_active[NL-1:CS_PORT_DS0]),
      .ing_sb_wr_req       (),
      .ing_sb_wr_cls       (),
      .ing_sb_wr_excl      (),
      .sb_ing_wr_gnt       (1'b0),
      .sb_ing_wr_cell      ({CS_CELL_W{1'b0}}),
      .ing_sb_wr_data      (),
      .ing_sb_wr_par       (),
      .voq_ing_link_ready  (mgmt_voq_link_ready),
      .voq_ing_link_idx    (mgmt_voq_link_idx),
      .ing_voq_link_valid  (mgmt_link_valid),
      .ing_voq_link_desc   (mgmt_link_desc),
      .ing_voq_link_tmask  (mgmt_link_tmask),
      .ing_voq_close_valid (mgmt_close_valid),
      .ing_voq_close_idx   (mgmt_close_idx),
      .ing_voq_close_cells (mgmt_close_cells),
      .ing_voq_close_ncell (mgmt_close_ncell),
      .ing_voq_close_bad   (mgmt_close_bad),
      .ing_voq_close_digest(mgmt_close_digest),
      .ing_voq_drop_valid  (mgmt_drop_valid),
      .voq_ing_drop_ready  (mgmt_drop_ready),
      .ing_voq_drop_cells  (mgmt_drop_cells),
      .ing_voq_drop_ncell  (mgmt_drop_ncell),
      .ing_voq_drop_cls    (mgmt_drop_cls),
      .ing_ct              (ing_xb_ct[MGMT*CS_CT_W+:CS_CT_W]),
      .ing_ort_lk_valid    (mgmt_lk_valid),
      .ing_ort_lk_hdr      (),
      .ing_ort_lk_tbl      (),
      .ing_ort_lk_upalso   (),
      .ing_ort_lk_retry    (),
      .ing_ort_lk_final    (),
      .ing_ort_park_room   (),
      .ort_ing_lk_done     (mgmt_lk_done_q),
      .ort_ing_lk_hit      (1'b0),
      .ort_ing_lk_wait     (1'b0),
      .ort_ing_lk_park     (1'b0),
      .ort_ing_lk_path     (1'b0),
      .ort_ing_lk_moved    (1'b0),
      .ort_ing_lk_tbl      (4'd0),
      .ort_ing_lk_idx      ({UPW{1'b0}}),
      .ort_ing_lk_last     (1'b0),
      .ort_ing_cl_void     (1'b0),
      .ort_ing_reuse_valid ({CS_NUM_UP{1'b0}}),
      .ort_ing_reuse_key   ({CS_NUM_UP * CS_KEY_W{1'b0}}),
      .ing_ort_cl_valid    (),
      .ing_ort_cl_tbl      (),
      .ing_ort_cl_idx      (),
      .ing_ort_cl_good     (),
      .ing_ort_ln_valid    (),
      .cont_ing_inj_valid  (1'b0),
      .cont_ing_inj_hdr    (96'd0),
      .cont_ing_inj_track  (1'b0),
      .ing_cont_inj_ready  (),
      .cont_contained      (cont_cfg_contained),
      .cfg_slot_ca         (cfg_cont_ca),
      .cfg_ing_valid       (mgmt_ing_valid),
      .cfg_ing_hdr         (mgmt_ing_hdr),
      .cfg_ing_data        (mgmt_ing_data),
      .cfg_ing_hasdata     (mgmt_ing_hasdata),
      .ing_cfg_ready       (mgmt_ing_ready),
      .cfg_br              (cfg_br),
      .cfg_ct_en           (1'b0),
      .cred_ing_lim_valid  (1'b0),
      .cred_ing_lim_hdr    (24'd0),
      .cred_ing_lim_data   (36'd0),
      .cred_ing_inf_hdr    (3'b111),
      .cred_ing_inf_data   (3'b111),
      .cred_ing_rx_clr     (1'b0),
      .ing_cred_rx_valid   (),
      .ing_cred_rx_cls     (),
      .ing_cred_rx_data    (),
      .ing_cred_ret_valid  (),
      .ing_cred_ret_cls    (),
      .ing_cred_ret_data   (),
      .ing_cred_ret_held   (),
      .ing_err_evt         (mgmt_ing_err_evt),
      .ing_err_hlog_valid  (mgmt_ing_hlog_valid),
      .ing_err_hlog        (mgmt_ing_hlog),
      .ing_err_msg_valid   (),
      .ing_err_msg_code    (),
      .ing_err_msg_fn      (),
      .ing_err_msg_fwd     (),
      .ing_idle            (),
      .fo_ing_discard      (1'b0),
      .fo_ing_park_discard ({CS_NUM_UP{1'b0}}),
      .ing_fo_park_path    ()
  );

  // the switch's own completions are never tracked, so a lookup from the
  // management ingress is answered as a miss-free pass at once
  reg mgmt_lk_q1;
  reg mgmt_lk_q2;
  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mgmt_lk_q1 <= 1'b0;
      mgmt_lk_q2 <= 1'b0;
    end else begin
      mgmt_lk_q1 <= mgmt_lk_valid;
      mgmt_lk_q2 <= mgmt_lk_q1;
    end
  end
  assign mgmt_lk_done_q = mgmt_lk_q2;

  cs_voq #(
      .NUM_SLOTS(NUM_SLOTS),
      .ENTRIES  (CS_DESC_MGMT_ENTRIES),
      .NUM_FREE (1)
  ) u_mgmt_voq (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .voq_ing_link_ready  (mgmt_voq_link_ready),
      .voq_ing_link_idx    (mgmt_voq_link_idx),
      .ing_voq_link_valid  (mgmt_link_valid),
      .ing_voq_link_desc   (mgmt_link_desc),
      .ing_voq_link_tmask  (mgmt_link_tmask),
      .ing_voq_close_valid (mgmt_close_valid),
      .ing_voq_close_idx   (mgmt_close_idx),
      .ing_voq_close_cells (mgmt_close_cells),
      .ing_voq_close_ncell (mgmt_close_ncell),
      .ing_voq_close_bad   (mgmt_close_bad),
      .ing_voq_close_digest(mgmt_close_digest),
      .ing_voq_drop_valid  (mgmt_drop_valid),
      .voq_ing_drop_ready  (mgmt_drop_ready),
      .ing_voq_drop_cells  (mgmt_drop_cells),
      .ing_voq_drop_ncell  (mgmt_drop_ncell),
      .ing_voq_drop_cls    (mgmt_drop_cls),
      .voq_xb_cand         (voq_xb_cand[MGMT*NQ+:NQ]),
      .voq_xb_cand_dcred   (voq_xb_cand_dcred[MGMT*NQ*CS_DCRED_W+:NQ*CS_DCRED_W]),
      .xb_voq_req_valid    (xb_voq_req_valid[MGMT]),
      .xb_voq_req_tgt      (xb_voq_req_tgt[MGMT*CS_TGT_W+:CS_TGT_W]),
      .xb_voq_req_cls      (xb_voq_req_cls[MGMT*CS_CLS_W+:CS_CLS_W]),
      .voq_xb_ans_valid    (voq_xb_ans_valid[MGMT]),
      .voq_xb_ans_acc      (voq_xb_ans_acc[MGMT]),
      .voq_xb_ans_desc     (voq_xb_ans_desc[MGMT*CS_DESC_DATA_W+:CS_DESC_DATA_W]),
      .voq_xb_ans_idx      (voq_xb_ans_idx[MGMT*IW+:IW]),
      .voq_xb_ans_uncorr   (voq_xb_ans_uncorr[MGMT]),
      .voq_xb_bc_offer     (voq_xb_bc_offer[MGMT*NT+:NT]),
      .xb_voq_bc_req       (xb_voq_bc_req[MGMT*NT+:NT]),
      .voq_xb_bc_acc       (voq_xb_bc_acc[MGMT*NT+:NT]),
      .voq_xb_bc_idx       (voq_xb_bc_idx[MGMT*IW+:IW]),
      .voq_xb_bc_desc      (voq_xb_bc_desc[MGMT*CS_DESC_DATA_W+:CS_DESC_DATA_W]),
      .xb_voq_commit_valid (xb_voq_commit_valid[MGMT*NS+:NS]),
      .xb_voq_commit_idx   (xb_voq_commit_idx[MGMT*NS*IW+:NS*IW]),
      .xb_voq_commit_drop  (xb_voq_commit_drop[MGMT*NS+:NS]),
      .xb_voq_rb_valid     (xb_voq_rb_valid[MGMT*NS+:NS]),
      .xb_voq_rb_cls       (xb_voq_rb_cls[MGMT*NS*CS_CLS_W+:NS*CS_CLS_W]),
      .xb_voq_rb_idx       (xb_voq_rb_idx[MGMT*NS*IW+:NS*IW]),
      .voq_sb_free_valid   (),
      .voq_sb_free_cell    (),
      .voq_sb_free_cls     (),
      .voq_cred_ret_valid  (),
      .voq_cred_ret_cls    (),
      .voq_cred_ret_data   (),
      .voq_err_evt         (voq_err_evt[EW*MGMT+:EW])
  );

  cs_egr #(
      .NUM_SLOTS(NUM_SLOTS),
      .PORT     (MGMT)
  ) u_mgmt_egr (
      .clk(clk),
      .rst_n(core_rst_n),
      .xb_egr_cand(xb_egr_cand[MGMT*NS*CS_NUM_CLS+:NS*CS_NUM_CLS]),
      .xb_egr_cand_dcred  (xb_egr_cand_dcred[MGMT*NS*CS_NUM_CLS*CS_DCRED_W+:NS*CS_NUM_CLS*CS_DCRED_W]),
      .egr_xb_req_valid(egr_xb_req_valid[MGMT]),
      .egr_xb_req_src(egr_xb_req_src[MGMT*SW+:SW]),
      .egr_xb_req_cls(egr_xb_req_cls[MGMT*CS_CLS_W+:CS_CLS_W]),
      .xb_egr_req_done(xb_egr_req_done[MGMT]),
      .xb_egr_req_acc(xb_egr_req_acc[MGMT]),
      .xb_egr_desc_valid(xb_egr_desc_valid[MGMT]),
      .xb_egr_desc(xb_egr_desc[MGMT*CS_DESC_DATA_W+:CS_DESC_DATA_W]),
      .xb_egr_desc_src(xb_egr_desc_src[MGMT*SW+:SW]),
      .xb_egr_desc_idx(xb_egr_desc_idx[MGMT*IW+:IW]),
      .xb_egr_desc_uncorr(xb_egr_desc_uncorr[MGMT]),
      .xb_egr_ct(xb_egr_ct),
      .egr_xb_commit_valid(egr_xb_commit_valid[MGMT]),
      .egr_xb_commit_src(egr_xb_commit_src[MGMT*SW+:SW]),
      .egr_xb_commit_idx(egr_xb_commit_idx[MGMT*IW+:IW]),
      .egr_xb_commit_drop(egr_xb_commit_drop[MGMT]),
      .egr_xb_rb_valid(egr_xb_rb_valid[MGMT]),
      .egr_xb_rb_src(egr_xb_rb_src[MGMT*SW+:SW]),
      .egr_xb_rb_cls(egr_xb_rb_cls[MGMT*CS_CLS_W+:CS_CLS_W]),
      .egr_xb_rb_idx(egr_xb_rb_idx[MGMT*IW+:IW]),
      .egr_sb_rd_req(),
      .egr_sb_rd_cell(),
      .sb_egr_rd_gnt(1'b0),
      .sb_egr_rd_valid(1'b0),
      .sb_egr_rd_data({CS_CELL_BITS{1'b0}}),
      .sb_egr_rd_par({CS_CELL_PAR_W{1'b0}}),
      .sb_egr_rd_uncorr(1'b0),
      .egr_dll_valid(),
      .egr_dll_sop(),
      .egr_dll_eop(),
      .egr_dll_data(),
      .egr_dll_cnt(),
      .egr_dll_nullify(),
      .dll_egr_ready(1'b0),
      .dll_egr_commit(1'b0),
      .dll_egr_active(1'b1),
      .fo_egr_valid(1'b0),
      .fo_egr_sop(1'b0),
      .fo_egr_eop(1'b0),
      .fo_egr_data({CS_DS_BITS{1'b0}}),
      .fo_egr_cnt(5'd0),
      .fo_egr_cls(2'd0),
      .fo_egr_dcred(6'd0),
      .egr_fo_ready(),
      .egr_fo_commit(),
      .cred_egr_hdr_avail({24{1'b1}}),
      .cred_egr_data_avail({36{1'b1}}),
      .egr_cred_take_valid(),
      .egr_cred_take_cls(),
      .egr_cred_take_data(),
      .egr_cred_give_valid(),
      .egr_cred_give_cls(),
      .egr_cred_give_hdr(),
      .egr_cred_give_data(),
      .ort_egr_rsv_idx({UPW{1'b0}}),
      .ort_egr_rsv_next({UPW{1'b0}}),
      .ort_egr_rsv_avail({CS_ORT_OFFER_W{1'b0}}),
      .egr_ort_rsv_valid(),
      .egr_ort_key_valid(),
      .egr_ort_key_idx(),
      .egr_ort_key_hdr(),
      .egr_ort_free_valid(),
      .egr_ort_free_idx(),
      .egr_ort_qk_valid(),
      .egr_ort_qk_key(),
      .egr_ort_qk_new(),
      .egr_ort_qk_idx(),
      .ort_egr_qk_hold(1'b0),
      .cont_egr_drain(1'b0),
      .egr_cont_np_valid(),
      .egr_cont_np_hdr(),
      .cont_egr_np_ready(1'b1),
      .egr_cont_err_valid(),
      .egr_cont_err_hdr(),
      .egr_cont_err_addr_ok(),
      .cont_egr_err_ready(1'b1),
      .egr_cfg_valid(mgmt_egr_valid),
      .egr_cfg_hdr(mgmt_egr_hdr),
      .egr_cfg_data(mgmt_egr_data),
      .cfg_egr_ready(mgmt_egr_ready),
      .egr_err_evt(mgmt_egr_err_evt),
      .egr_err_hlog_valid(mgmt_egr_hlog_valid),
      .egr_err_hlog(mgmt_egr_hlog),
      .egr_fo_idle(),
      .egr_fo_pend()
  );

  // shared buffer
  cs_sbuf #(
      .NUM_SLOTS     (NUM_SLOTS),
      .CELLS_PER_BANK(SB_CELLS_PER_BANK),
      .RESV_UP_P     (SB_RESV_UP_P),
      .RESV_UP_NP    (SB_RESV_UP_NP),
      .RESV_UP_CPL   (SB_RESV_UP_CPL),
      .RESV_DS_P     (SB_RESV_DS_P),
      .RESV_DS_NP    (SB_RESV_DS_NP),
      .RESV_DS_CPL   (SB_RESV_DS_CPL)
  ) u_sbuf (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .sb_init_done     (sb_init_done),
      .ing_sb_wr_req    (ing_sb_wr_req),
      .ing_sb_wr_cls    (ing_sb_wr_cls),
      .ing_sb_wr_excl   (ing_sb_wr_excl),
      .sb_ing_wr_gnt    (sb_ing_wr_gnt),
      .sb_ing_wr_cell   (sb_ing_wr_cell),
      .ing_sb_wr_data   (ing_sb_wr_data),
      .ing_sb_wr_par    (ing_sb_wr_par),
      .egr_sb_rd_req    (egr_sb_rd_req),
      .egr_sb_rd_cell   (egr_sb_rd_cell),
      .sb_egr_rd_gnt    (sb_egr_rd_gnt),
      .sb_egr_rd_valid  (sb_egr_rd_valid),
      .sb_egr_rd_data   (sb_egr_rd_data),
      .sb_egr_rd_par    (sb_egr_rd_par),
      .sb_egr_rd_uncorr (sb_egr_rd_uncorr),
      .voq_sb_free_valid(voq_sb_free_valid),
      .voq_sb_free_cell (voq_sb_free_cell),
      .voq_sb_free_cls  (voq_sb_free_cls),
      .sb_cred_used     (sb_cred_used),
      .sb_cred_pool_free(sb_cred_pool_free),
      .sb_err_evt       (sb_err_evt),
      .sb_sbe_count     (sb_sbe_count),
      .sb_dbe_count     (sb_dbe_count)
  );

  // crossbar
  cs_xbar #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_xbar (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .voq_xb_cand        (voq_xb_cand),
      .voq_xb_cand_dcred  (voq_xb_cand_dcred),
      .xb_voq_req_valid   (xb_voq_req_valid),
      .xb_voq_req_tgt     (xb_voq_req_tgt),
      .xb_voq_req_cls     (xb_voq_req_cls),
      .voq_xb_ans_valid   (voq_xb_ans_valid),
      .voq_xb_ans_acc     (voq_xb_ans_acc),
      .voq_xb_ans_desc    (voq_xb_ans_desc),
      .voq_xb_ans_idx     (voq_xb_ans_idx),
      .voq_xb_ans_uncorr  (voq_xb_ans_uncorr),
      .voq_xb_bc_offer    (voq_xb_bc_offer),
      .xb_voq_bc_req      (xb_voq_bc_req),
      .voq_xb_bc_acc      (voq_xb_bc_acc),
      .voq_xb_bc_idx      (voq_xb_bc_idx),
      .voq_xb_bc_desc     (voq_xb_bc_desc),
      .xb_voq_commit_valid(xb_voq_commit_valid),
      .xb_voq_commit_idx  (xb_voq_commit_idx),
      .xb_voq_commit_drop (xb_voq_commit_drop),
      .xb_voq_rb_valid    (xb_voq_rb_valid),
      .xb_voq_rb_cls      (xb_voq_rb_cls),
      .xb_voq_rb_idx      (xb_voq_rb_idx),
      .ing_xb_ct          (ing_xb_ct),
      .fo_xb_bind         (fo_xb_bind),
      .fo_xb_hold         (fo_xb_hold),
      .xb_egr_cand        (xb_egr_cand),
      .xb_egr_cand_dcred  (xb_egr_cand_dcred),
      .egr_xb_req_valid   (egr_xb_req_valid),
      .egr_xb_req_src     (egr_xb_req_src),
      .egr_xb_req_cls     (egr_xb_req_cls),
      .xb_egr_req_done    (xb_egr_req_done),
      .xb_egr_req_acc     (xb_egr_req_acc),
      .xb_egr_desc_valid  (xb_egr_desc_valid),
      .xb_egr_desc        (xb_egr_desc),
      .xb_egr_desc_src    (xb_egr_desc_src),
      .xb_egr_desc_idx    (xb_egr_desc_idx),
      .xb_egr_desc_uncorr (xb_egr_desc_uncorr),
      .xb_egr_ct          (xb_egr_ct),
      .egr_xb_commit_valid(egr_xb_commit_valid),
      .egr_xb_commit_src  (egr_xb_commit_src),
      .egr_xb_commit_idx  (egr_xb_commit_idx),
      .egr_xb_commit_drop (egr_xb_commit_drop),
      .egr_xb_rb_valid    (egr_xb_rb_valid),
      .egr_xb_rb_src      (egr_xb_rb_src),
      .egr_xb_rb_cls      (egr_xb_rb_cls),
      .egr_xb_rb_idx      (egr_xb_rb_idx)
  );

  // partner and local credits
  cs_credit #(
      .NUM_SLOTS (NUM_SLOTS),
      .POOL_CELLS(SB_POOL_CELLS)
  ) u_credit (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .dll_cred_fc_valid  (dll_cred_fc_valid),
      .dll_cred_fc_init   (dll_cred_fc_init),
      .dll_cred_fc_cls    (dll_cred_fc_cls),
      .dll_cred_fc_hdr    (dll_cred_fc_hdr),
      .dll_cred_fc_data   (dll_cred_fc_data),
      .dll_cred_dl_active (dll_cred_dl_active),
      .dll_cred_rx_start  (dll_cred_rx_start),
      .dll_cred_rx_drained(dll_cred_rx_drained),
      .egr_cred_take_valid(egr_cred_take_valid),
      .egr_cred_take_cls  (egr_cred_take_cls),
      .egr_cred_take_data (egr_cred_take_data),
      .egr_cred_give_valid(egr_cred_give_valid),
      .egr_cred_give_cls  (egr_cred_give_cls),
      .egr_cred_give_hdr  (egr_cred_give_hdr),
      .egr_cred_give_data (egr_cred_give_data),
      .cred_egr_hdr_ok    (),
      .cred_egr_hdr_avail (cred_egr_hdr_avail),
      .cred_egr_data_avail(cred_egr_data_avail),
      .voq_cred_ret_valid (voq_cred_ret_valid),
      .voq_cred_ret_cls   (voq_cred_ret_cls),
      .voq_cred_ret_data  (voq_cred_ret_data),
      .ing_cred_rx_valid  (ing_cred_rx_valid),
      .ing_cred_rx_cls    (ing_cred_rx_cls),
      .ing_cred_rx_data   (ing_cred_rx_data),
      .ing_cred_ret_valid (ing_cred_ret_valid),
      .ing_cred_ret_cls   (ing_cred_ret_cls),
      .ing_cred_ret_data  (ing_cred_ret_data),
      .ing_cred_ret_held  (ing_cred_ret_held),
      .ing_cred_idle      (ing_cred_idle),
      .sb_cred_used       (sb_cred_used),
      .sb_cred_pool_free  (sb_cred_pool_free),
      .cred_dll_adv_hdr   (cred_dll_adv_hdr),
      .cred_dll_adv_data  (cred_dll_adv_data),
      .cred_dll_upd_req   (cred_dll_upd_req),
      .cred_ing_lim_valid (cred_ing_lim_valid),
      .cred_ing_lim_hdr   (cred_ing_lim_hdr),
      .cred_ing_lim_data  (cred_ing_lim_data),
      .cred_ing_inf_hdr   (cred_ing_inf_hdr),
      .cred_ing_inf_data  (cred_ing_inf_data),
      .cred_ing_rx_clr    (cred_ing_rx_clr)
  );

  // request tracker
  cs_ort #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_ort (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .ort_egr_rsv_ok     (),
      .ort_egr_rsv_idx    (ort_egr_rsv_idx),
      .ort_egr_rsv_next   (ort_egr_rsv_next),
      .ort_egr_rsv_avail  (ort_egr_rsv_avail),
      .egr_ort_rsv_valid  (egr_ort_rsv_valid),
      .egr_ort_key_valid  (egr_ort_key_valid),
      .egr_ort_key_idx    (egr_ort_key_idx),
      .egr_ort_key_hdr    (egr_ort_key_hdr),
      .egr_ort_free_valid (egr_ort_free_valid),
      .egr_ort_free_idx   (egr_ort_free_idx),
      .ing_ort_lk_valid   (ing_ort_lk_valid),
      .ing_ort_lk_hdr     (ing_ort_lk_hdr),
      .ing_ort_lk_tbl     (ing_ort_lk_tbl),
      .ing_ort_lk_upalso  (ing_ort_lk_upalso),
      .ing_ort_lk_retry   (up_ort_lk_retry),
      .ing_ort_lk_final   (up_ort_lk_final),
      .ing_ort_park_room  (up_ort_park_room),
      .ort_ing_lk_done    (ort_ing_lk_done),
      .ort_ing_lk_hit     (ort_ing_lk_hit),
      .ort_ing_lk_wait    (ort_ing_lk_wait),
      .ort_ing_lk_park    (ort_up_lk_park),
      .ort_ing_lk_path    (ort_up_lk_path),
      .ort_ing_lk_moved   (ort_up_lk_moved),
      .ort_ing_lk_tbl     (ort_ing_lk_tbl),
      .ort_ing_lk_idx     (ort_ing_lk_idx),
      .ort_ing_lk_last    (ort_ing_lk_last),
      .ort_ing_cl_void    (ort_ing_cl_void),
      .ort_ing_reuse_valid(ort_up_reuse_valid),
      .ort_ing_reuse_key  (ort_up_reuse_key),
      .ing_ort_cl_valid   (ing_ort_cl_valid),
      .ing_ort_cl_tbl     (ing_ort_cl_tbl),
      .ing_ort_cl_idx     (ing_ort_cl_idx),
      .ing_ort_cl_good    (ing_ort_cl_good),
      .ing_ort_ln_valid   (up_ort_ln_valid),
      .ing_ort_ln_taken   (up_ort_ln_taken),
      .ing_ort_ln_cls     (up_ort_ln_cls),
      .ing_ort_ln_idx     (up_ort_ln_idx),
      .ing_ort_ln_hdr     (up_ort_ln_hdr),
      .ing_ort_ln_bad     (up_ort_ln_bad),
      .ing_ort_ln_bad_idx (up_ort_ln_bad_idx),
      .xb_ort_commit_valid(xb_voq_commit_valid[0+:CS_NUM_UP*NS]),
      .xb_ort_commit_idx  (xb_voq_commit_idx[0+:CS_NUM_UP*NS*IW]),
      .cfg_ort_sec_bus    (cfg_br[CS_BR_SEC_BUS_LSB+:CS_BR_BUS_W]),
      .cfg_ort_sub_bus    (cfg_br[CS_BR_SUB_BUS_LSB+:CS_BR_BUS_W]),
      .ort_stale_count    (),
      .fo_ort_walk_en     (fo_ort_walk_en),
      .fo_ort_walk_path   (fo_ort_walk_path),
      .fo_ort_walk_ready  (fo_ort_walk_ready),
      .ort_fo_walk_valid  (ort_fo_walk_valid),
      .ort_fo_walk_idx    (ort_fo_walk_idx),
      .ort_fo_walk_hdr    (ort_fo_walk_hdr),
      .ort_fo_walk_kind   (ort_fo_walk_kind),
      .ort_fo_walk_rem    (ort_fo_walk_rem),
      .ort_fo_walk_bad    (ort_fo_walk_bad),
      .ort_fo_walk_idle   (ort_fo_walk_idle),
      .fo_ort_rw_valid    (fo_ort_rw_valid),
      .fo_ort_rw_idx      (fo_ort_rw_idx),
      .fo_ort_rw_path     (fo_ort_rw_path),
      .dll_ort_active     (dll_dl_active[CS_NUM_UP-1:0]),
      .fo_ort_chk_idx     (fo_ort_chk_idx),
      .ort_fo_chk_live    (ort_fo_chk_live),
      .ort_fo_chk_rem     (ort_fo_chk_rem),
      .ort_fo_path_count  (ort_fo_path_count),
      .fo_ort_cp_valid    (fo_ort_cp_valid),
      .fo_ort_cp_idx      (fo_ort_cp_idx),
      .egr_ort_qk_valid   (egr_ort_qk_valid),
      .egr_ort_qk_key     (egr_ort_qk_key),
      .egr_ort_qk_new     (egr_ort_qk_new),
      .egr_ort_qk_idx     (egr_ort_qk_idx),
      .ort_egr_qk_hold    (ort_egr_qk_hold),
      .cont_ort_walk_en   (cont_ort_walk_en),
      .cont_ort_walk_ready(cont_ort_walk_ready),
      .ort_cont_walk_valid(ort_cont_walk_valid),
      .ort_cont_walk_idx  (ort_cont_walk_idx),
      .ort_cont_walk_hdr  (ort_cont_walk_hdr),
      .ort_cont_walk_kind (ort_cont_walk_kind),
      .ort_cont_walk_rem  (ort_cont_walk_rem),
      .ort_cont_walk_idle (ort_cont_walk_idle),
      .ort_cont_empty     (ort_cont_empty),
      .ort_cont_count     (ort_cont_count),
      .ort_cont_walk_bad  (ort_cont_walk_bad),
      .ort_err_sbe        (ort_err_sbe),
      .ort_err_dbe        (ort_err_dbe)
  );

  // Tracker row checks join the events of the egress that sent the request,
  // UP0 for the upstream table. The egresses raise no SECDED event, so
  // SBE_CNT and DBE_CNT count every row, which they would not if the events
  // shared a source with a descriptor store.
  localparam [EW-1:0] ORT_SBE_EVT = ({{EW - 1{1'b0}}, 1'b1} << CS_EVT_SECDED_SBE) |
      ({{EW - 1{1'b0}}, 1'b1} << CS_EVT_COR_INTERNAL);
  localparam [EW-1:0] ORT_DBE_EVT = {{EW - 1{1'b0}}, 1'b1} << CS_EVT_SECDED_DBE;
  localparam [EW-1:0] INJ_BAD_EVT = {{EW - 1{1'b0}}, 1'b1} << CS_EVT_UNC_INTERNAL;

  // A damaged row is logged as an uncorrectable internal error when its
  // Completer Abort enters the ingress, with the completion as the header,
  // because the row's own header cannot be trusted.
  wire [NL-1:0] inj_bad_logged = cont_ing_inj_valid & ing_cont_inj_ready & cont_ing_inj_bad;
  wire [NL*EW-1:0] inj_err_evt;
  wire [NL-1:0] err_egr_hlog_valid = egr_err_hlog_valid | inj_bad_logged;
  wire [NL*HW-1:0] err_egr_hlog;

  genvar inj_port;
  generate
    for (inj_port = 0; inj_port < NL; inj_port = inj_port + 1) begin : g_inj_evt
      assign inj_err_evt[inj_port*EW+:EW] = {EW{inj_bad_logged[inj_port]}} & INJ_BAD_EVT;
      assign err_egr_hlog[inj_port*HW+:HW] = inj_bad_logged[inj_port] ?
          {{HW - 96{1'b0}}, cont_ing_inj_hdr[96*inj_port+:96]} : egr_err_hlog[inj_port*HW+:HW];
    end
  endgenerate

  genvar ort_table;
  generate
    for (ort_table = 0; ort_table <= NUM_SLOTS; ort_table = ort_table + 1) begin : g_ort_evt
      localparam integer EGRESS = (ort_table == 0) ? 0 : ort_table + 1;

      assign ort_err_evt[EGRESS*EW+:EW] = ({EW{ort_err_sbe[ort_table]}} & ORT_SBE_EVT) |
          ({EW{ort_err_dbe[ort_table]}} & ORT_DBE_EVT);
    end
  endgenerate

  assign ort_err_evt[EW+:EW] = {EW{1'b0}};

  // containment and completion synthesis
  wire [NUM_SLOTS-1:0] hp_slot_present;

  // The containment engine sees the slot links one cycle late, because the
  // state of the data link layer would otherwise run through its completion
  // synthesizer in the same cycle. The egress stops on the link state itself.
  reg  [NUM_SLOTS-1:0] cont_dl_active_q;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) cont_dl_active_q <= {NUM_SLOTS{1'b0}};
    else cont_dl_active_q <= dll_dl_active[NL-1:CS_PORT_DS0];
  end

  cs_cont #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_cont (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .cfg_cont_release    (cfg_cont_release),
      .cfg_cont_policy_ca  (cfg_cont_ca),
      .cfg_cont_trig_en    (cfg_cont_trig_en),
      .cfg_cont_int_bus    (cfg_int_bus),
      .cfg_cont_usp_bus    (cfg_usp_id[15:8]),
      .cfg_cont_quiesce    (cfg_cont_quiesce),
      .cont_cfg_contained  (cont_cfg_contained),
      .cont_cfg_status     (cont_cfg_status),
      .cont_err_sp_evt     (cont_err_sp_evt),
      .err_cont_trigger    (err_cont_trigger),
      .hp_slot_present     (hp_slot_present),
      .cfg_cont_hot_reset  (ds_hot_reset),
      .dll_cont_active     (cont_dl_active_q),
      .dll_cont_rply_empty (dll_rply_empty[NL-1:CS_PORT_DS0]),
      .cont_link_disable   (cont_link_disable),
      .cont_egr_hold       (cont_egr_hold),
      .egr_cont_idle       (egr_cont_idle),
      .egr_cont_queued     (egr_cont_queued),
      .cont_egr_drain      (cont_egr_drain),
      .egr_cont_np_valid   (egr_cont_np_valid),
      .egr_cont_np_hdr     (egr_cont_np_hdr),
      .cont_egr_np_ready   (cont_egr_np_ready),
      .cont_ort_walk_en    (cont_ort_walk_en),
      .cont_ort_walk_ready (cont_ort_walk_ready),
      .ort_cont_walk_valid (ort_cont_walk_valid),
      .ort_cont_walk_idx   (ort_cont_walk_idx),
      .ort_cont_walk_hdr   (ort_cont_walk_hdr),
      .ort_cont_walk_kind  (ort_cont_walk_kind),
      .ort_cont_walk_rem   (ort_cont_walk_rem),
      .ort_cont_walk_bad   (ort_cont_walk_bad),
      .ort_cont_walk_idle  (ort_cont_walk_idle),
      .ort_cont_empty      (ort_cont_empty),
      .ort_cont_count      (ort_cont_count),
      .fo_cont_wo_valid    (fo_cont_wo_valid),
      .fo_cont_wo_port     (fo_cont_wo_port),
      .fo_cont_wo_hdr      (fo_cont_wo_hdr),
      .fo_cont_wo_rem      (fo_cont_wo_rem),
      .fo_cont_wo_bad      (fo_cont_wo_bad),
      .cont_fo_wo_ready    (cont_fo_wo_ready),
      .egr_cont_err_valid  (egr_cont_err_valid),
      .egr_cont_err_hdr    (egr_cont_err_hdr),
      .egr_cont_err_addr_ok(egr_cont_err_addr_ok),
      .cont_egr_err_ready  (cont_egr_err_ready),
      .cont_ing_inj_valid  (cont_ing_inj_valid),
      .cont_ing_inj_hdr    (cont_ing_inj_hdr),
      .cont_ing_inj_track  (cont_ing_inj_track),
      .cont_ing_inj_bad    (cont_ing_inj_bad),
      .ing_cont_inj_ready  (ing_cont_inj_ready)
  );

  // path bindings and failover
  cs_fover #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_fover (
      .clk(clk),
      .rst_n(core_rst_n),
      .cfg_fo_mode_aa(cfg_fo_mode[0]),
      .cfg_fo_auto(!cfg_fo_mode[1]),
      .cfg_fo_active(cfg_fo_mode[2]),
      .cfg_fo_affinity(cfg_fo_affinity),
      .cfg_fo_mgmt_path(cfg_fo_mode[3]),
      .cfg_fo_move_valid(cfg_fo_move),
      .cfg_fo_move_src(cfg_fo_move_src),
      .cfg_fo_move_path(cfg_fo_move_path),
      .fo_cfg_bind(fo_cfg_bind),
      .fo_cfg_held(fo_cfg_held),
      .fo_cfg_move_busy(fo_cfg_move_busy),
      .fo_cfg_move_done(fo_cfg_move_done),
      .fo_cfg_move_reject(fo_cfg_move_reject),
      .dll_fo_active(dll_dl_active[CS_NUM_UP-1:0]),
      .dll_fo_rply_empty(dll_rply_empty[CS_NUM_UP-1:0]),
      .dll_fo_seq_next(up_fo_seq_next),
      .dll_fo_seq_acked(up_fo_seq_acked),
      .egr_fo_pend(up_egr_fo_pend),
      .egr_fo_idle(egr_fo_idle),
      .dll_fo_rx_drained(up_rx_drained),
      .ing_fo_idle(up_ing_idle),
      .ort_fo_path_count(ort_fo_path_count),
      .fo_xb_bind(fo_xb_bind),
      .fo_xb_hold(fo_xb_hold),
      .cfg_fo_proceed(cfg_fo_proceed),
      .fo_cfg_status(fo_cfg_status),
      .fo_err_sp_evt(fo_err_sp_evt),
      .mac_fo_link_up(up_link_up),
      .fo_dll_hold(fo_dll_hold),
      .fo_dll_rd_start(fo_dll_rd_start),
      .dll_fo_rd_valid(up_fo_rd_valid),
      .dll_fo_rd_sop(up_fo_rd_sop),
      .dll_fo_rd_eop(up_fo_rd_eop),
      .dll_fo_rd_data(up_fo_rd_data),
      .dll_fo_rd_cnt(up_fo_rd_cnt),
      .dll_fo_rd_bad(up_fo_rd_bad),
      .dll_fo_rd_lost(up_fo_rd_lost),
      .fo_dll_rd_ready(fo_dll_rd_ready),
      .dll_fo_rd_done(up_fo_rd_done),
      .fo_dll_purge(fo_dll_purge),
      .fo_dll_resume(fo_dll_resume),
      .fo_dll_free(fo_dll_free),
      .dll_fo_unacked(up_fo_unacked),
      .dll_fo_split(up_fo_split),
      .fo_ing_discard(fo_ing_discard),
      .fo_egr_valid(fo_egr_valid),
      .fo_egr_sop(fo_egr_sop),
      .fo_egr_eop(fo_egr_eop),
      .fo_egr_data(fo_egr_data),
      .fo_egr_cnt(fo_egr_cnt),
      .fo_egr_cls(fo_egr_cls),
      .fo_egr_dcred(fo_egr_dcred),
      .egr_fo_ready(up_egr_fo_ready),
      .egr_fo_commit(up_egr_fo_commit),
      .cred_fo_np_ok({
        |cred_egr_hdr_avail[(CS_NUM_CLS+CS_CLS_NP)*CS_FC_HDR_W+:CS_FC_HDR_W],
        |cred_egr_hdr_avail[CS_CLS_NP*CS_FC_HDR_W+:CS_FC_HDR_W]
      }),
      .fo_ort_walk_en(fo_ort_walk_en),
      .fo_ort_walk_path(fo_ort_walk_path),
      .fo_ort_walk_ready(fo_ort_walk_ready),
      .ort_fo_walk_valid(ort_fo_walk_valid),
      .ort_fo_walk_idx(ort_fo_walk_idx),
      .ort_fo_walk_hdr(ort_fo_walk_hdr),
      .ort_fo_walk_kind(ort_fo_walk_kind),
      .ort_fo_walk_rem(ort_fo_walk_rem),
      .ort_fo_walk_bad(ort_fo_walk_bad),
      .ort_fo_walk_idle(ort_fo_walk_idle),
      .fo_ort_rw_valid(fo_ort_rw_valid),
      .fo_ort_rw_idx(fo_ort_rw_idx),
      .fo_ort_rw_path(fo_ort_rw_path),
      .fo_ort_cp_valid(fo_ort_cp_valid),
      .fo_ort_cp_idx(fo_ort_cp_idx),
      .fo_ort_chk_idx(fo_ort_chk_idx),
      .ort_fo_chk_live(ort_fo_chk_live),
      .ort_fo_chk_rem(ort_fo_chk_rem),
      .fo_cont_wo_valid(fo_cont_wo_valid),
      .fo_cont_wo_port(fo_cont_wo_port),
      .fo_cont_wo_hdr(fo_cont_wo_hdr),
      .fo_cont_wo_rem(fo_cont_wo_rem),
      .fo_cont_wo_bad(fo_cont_wo_bad),
      .cont_fo_wo_ready(cont_fo_wo_ready)
  );

  // the configuration space holds register values with byte 0 in bits 7:0,
  // while a tlp data dword carries its first byte in bits 31:24
  assign cfg_egr_data_reg = {
    mgmt_egr_data[7:0], mgmt_egr_data[15:8], mgmt_egr_data[23:16], mgmt_egr_data[31:24]
  };
  assign mgmt_ing_data = {
    cfg_ing_data_reg[7:0], cfg_ing_data_reg[15:8], cfg_ing_data_reg[23:16], cfg_ing_data_reg[31:24]
  };

  // hot reset from the host
  reg up_hot_reset_q;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) up_hot_reset_q <= 1'b0;
    else up_hot_reset_q <= |up_hot_reset;
  end

  // configuration space
  cs_cfg #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_cfg (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .up_hot_reset      (up_hot_reset_q),
      .egr_cfg_valid     (mgmt_egr_valid),
      .egr_cfg_hdr       (mgmt_egr_hdr),
      .egr_cfg_data      (cfg_egr_data_reg),
      .cfg_egr_ready     (mgmt_egr_ready),
      .cfg_ing_valid     (mgmt_ing_valid),
      .cfg_ing_hdr       (mgmt_ing_hdr),
      .cfg_ing_data      (cfg_ing_data_reg),
      .cfg_ing_hasdata   (mgmt_ing_hasdata),
      .ing_cfg_ready     (mgmt_ing_ready),
      .apb_cfg_valid     (apb_cfg_valid),
      .apb_cfg_write     (apb_cfg_write),
      .apb_cfg_addr      (apb_cfg_addr),
      .apb_cfg_wdata     (apb_cfg_wdata),
      .apb_cfg_strb      (apb_cfg_strb),
      .cfg_apb_done      (cfg_apb_done),
      .cfg_apb_rdata     (cfg_apb_rdata),
      .cfg_apb_err       (cfg_apb_err),
      .dll_cfg_dl_active (dll_dl_active),
      .mac_cfg_link_speed({ds_link_speed, up_link_speed}),
      .mac_cfg_link_width({ds_link_width, up_link_width}),
      .cfg_br            (cfg_br),
      .cfg_ct_en         (cfg_ct_en),
      .cfg_int_bus       (cfg_int_bus),
      .cfg_usp_id        (cfg_usp_id),
      .cfg_link_dis      (cfg_link_dis),
      .cfg_retrain       (cfg_retrain),
      .fo_cfg_status     (fo_cfg_status),
      .fo_cfg_bind       (fo_cfg_bind[NS-1:CS_PORT_DS0]),
      .fo_cfg_held       (fo_cfg_held[NS-1:CS_PORT_DS0]),
      .cfg_fo_mode       (cfg_fo_mode),
      .cfg_fo_affinity   (cfg_fo_affinity),
      .cfg_fo_proceed    (cfg_fo_proceed),
      .cfg_fo_move       (cfg_fo_move),
      .cfg_fo_move_src   (cfg_fo_move_src),
      .cfg_fo_move_path  (cfg_fo_move_path),
      .cont_cfg_status   (cont_cfg_status),
      .cfg_cont_trig_en  (cfg_cont_trig_en),
      .cfg_cont_ca       (cfg_cont_ca),
      .cfg_err_req_trig  (cfg_err_req_trig),
      .cfg_cont_release  (cfg_cont_release),
      .cfg_cont_quiesce  (cfg_cont_quiesce),
      .hp_cfg_set        (hp_cfg_set),
      .hp_cfg_state      (hp_cfg_state),
      .hp_cfg_intx       (hp_cfg_intx),
      .cfg_hp_slot_ctl   (cfg_hp_slot_ctl),
      .cfg_hp_debounce   (cfg_hp_debounce),
      .cfg_hp_slot_sts   (cfg_hp_slot_sts),
      .cfg_hp_ctl_wr     (cfg_hp_ctl_wr),
      .cfg_err_acc_valid (cfg_err_acc_valid),
      .cfg_err_acc_write (cfg_err_acc_write),
      .cfg_err_acc_fn    (cfg_err_acc_fn),
      .cfg_err_acc_dw    (cfg_err_acc_dw),
      .cfg_err_acc_wdata (cfg_err_acc_wdata),
      .cfg_err_acc_be    (cfg_err_acc_be),
      .err_cfg_rdata     (err_cfg_rdata),
      .cfg_err_fn_ctl    (cfg_err_fn_ctl),
      .cfg_err_fn_id     (cfg_err_fn_id),
      .err_cfg_devsts_set(err_cfg_devsts_set),
      .err_cfg_sts_set   (err_cfg_sts_set),
      .err_cfg_ecrc_chk  (err_cfg_ecrc_chk),
      .err_cfg_msg_valid (err_cfg_msg_valid),
      .err_cfg_msg_hdr   (err_cfg_msg_hdr),
      .cfg_err_msg_ready (cfg_err_msg_ready),
      .cfg_err_evt       (cfg_err_evt),
      .cfg_err_hlog_valid(cfg_err_hlog_valid),
      .cfg_err_hlog      (cfg_err_hlog)
  );

  // error collection
  wire [EW-1:0] sys_err_evt;
  reg [EW-1:0] sys_err_or;
  integer source;

  always @(*) begin
    sys_err_or = mgmt_ing_err_evt | mgmt_egr_err_evt | voq_err_evt[EW*MGMT+:EW];
    for (source = 0; source < CS_PORT_DS0; source = source + 1) begin
      sys_err_or = sys_err_or | voq_err_evt[EW*source+:EW];
    end
  end

  assign sys_err_evt = sys_err_or;

  // header log of the management port, then of the upstream and management
  // descriptor stores
  reg sys_hlog_valid;
  reg [HW-1:0] sys_hlog;
  integer hlog_source;

  always @(*) begin
    sys_hlog_valid = voq_xb_ans_valid[MGMT] && voq_xb_ans_uncorr[MGMT];
    sys_hlog = voq_xb_ans_desc[CS_DESC_DATA_W*MGMT+:HW];
    for (hlog_source = CS_PORT_DS0 - 1; hlog_source >= 0; hlog_source = hlog_source - 1) begin
      if (voq_xb_ans_valid[hlog_source] && voq_xb_ans_uncorr[hlog_source]) begin
        sys_hlog_valid = 1'b1;
        sys_hlog = voq_xb_ans_desc[CS_DESC_DATA_W*hlog_source+:HW];
      end
    end
    if (mgmt_egr_hlog_valid) begin
      sys_hlog_valid = 1'b1;
      sys_hlog = mgmt_egr_hlog;
    end
    if (mgmt_ing_hlog_valid) begin
      sys_hlog_valid = 1'b1;
      sys_hlog = mgmt_ing_hlog;
    end
  end

  cs_err #(
      .NUM_SLOTS(NUM_SLOTS),
      .SB_CNT_W (CS_SB_ERRCNT_W)
  ) u_err (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .up_hot_reset      (up_hot_reset_q),
      .dll_err_evt       (dll_err_evt),
      .ing_err_evt       (port_ing_err_evt),
      .ing_err_hlog_valid(port_ing_hlog_valid),
      .ing_err_hlog      (port_ing_hlog),
      .egr_err_evt       (egr_err_evt | ort_err_evt | inj_err_evt),
      .egr_err_hlog_valid(err_egr_hlog_valid),
      .egr_err_hlog      (err_egr_hlog),
      .sys_err_evt       (sys_err_evt),
      .sys_err_hlog_valid(sys_hlog_valid),
      .sys_err_hlog      (sys_hlog),
      .sb_err_evt        (sb_err_evt),
      .sb_err_sbe_count  (sb_sbe_count),
      .sb_err_dbe_count  (sb_dbe_count),
      .ing_err_msg_valid (slot_err_msg_valid),
      .ing_err_msg_code  (slot_err_msg_code),
      .ing_err_msg_fn    (slot_err_msg_fn),
      .ing_err_msg_fwd   (slot_err_msg_fwd),
      .cfg_err_req_trig  (cfg_err_req_trig),
      .cfg_err_link_dis  (cfg_link_dis[NL-1:CS_PORT_DS0] | cont_link_disable | ds_hot_reset),
      .hp_err_present    (hp_err_present),
      .cfg_err_evt       (cfg_err_evt),
      .cfg_err_hlog_valid(cfg_err_hlog_valid),
      .cfg_err_hlog      (cfg_err_hlog),
      .fo_err_sp_evt     (fo_err_sp_evt),
      .cont_err_sp_evt   (cont_err_sp_evt),
      .hp_err_sp_evt     (hp_err_sp_evt),
      .cfg_err_acc_valid (cfg_err_acc_valid),
      .cfg_err_acc_write (cfg_err_acc_write),
      .cfg_err_acc_fn    (cfg_err_acc_fn),
      .cfg_err_acc_dw    (cfg_err_acc_dw),
      .cfg_err_acc_wdata (cfg_err_acc_wdata),
      .cfg_err_acc_be    (cfg_err_acc_be),
      .err_cfg_rdata     (err_cfg_rdata),
      .cfg_err_fn_ctl    (cfg_err_fn_ctl),
      .cfg_err_fn_id     (cfg_err_fn_id),
      .err_cfg_devsts_set(err_cfg_devsts_set),
      .err_cfg_sts_set   (err_cfg_sts_set),
      .err_cfg_ecrc_chk  (err_cfg_ecrc_chk),
      .err_cfg_msg_valid (err_cfg_msg_valid),
      .err_cfg_msg_hdr   (err_cfg_msg_hdr),
      .cfg_err_msg_ready (cfg_err_msg_ready),
      .sp_irq            (sp_irq),
      .err_cont_trigger  (err_cont_trigger)
  );

  // hot-plug slot control
  cs_hp #(
      .NUM_SLOTS   (NUM_SLOTS),
      .PERST_CYCLES(PERST_CYCLES)
  ) u_hp (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .ds_present      (ds_present),
      .ds_attn_button  (ds_attn_button),
      .ds_mrl_open     (ds_mrl_open),
      .ds_pwr_fault    (ds_pwr_fault),
      .ds_pwr_en       (ds_pwr_en),
      .ds_perst_n      (ds_perst_n),
      .ds_attn_ind     (ds_attn_ind),
      .ds_pwr_ind      (ds_pwr_ind),
      .dll_hp_dl_active(dll_dl_active[NL-1:CS_PORT_DS0]),
      .cfg_hp_slot_ctl (cfg_hp_slot_ctl),
      .cfg_hp_debounce (cfg_hp_debounce),
      .cfg_hp_slot_sts (cfg_hp_slot_sts),
      .cfg_hp_ctl_wr   (cfg_hp_ctl_wr),
      .hp_cfg_set      (hp_cfg_set),
      .hp_cfg_state    (hp_cfg_state),
      .hp_cfg_intx     (hp_cfg_intx),
      .hp_slot_present (hp_slot_present),
      .hp_err_present  (hp_err_present),
      .hp_err_sp_evt   (hp_err_sp_evt)
  );

  // hot reset toward the slots
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_hot_reset
      assign ds_hot_reset[slot] = up_hot_reset_q | cfg_br[(1+slot)*CS_BRCFG_W+CS_BR_BC_SBR_BIT];
    end
  endgenerate

  // apb reset
  wire apb_rst_n;

  cs_rst_sync u_apb_rst (
      .clk      (pclk),
      .rst_in_n (presetn),
      .rst_out_n(apb_rst_n)
  );

  // apb bridge
  cs_apb u_apb (
      .pclk         (pclk),
      .presetn      (apb_rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .clk          (clk),
      .rst_n        (core_rst_n),
      .apb_cfg_valid(apb_cfg_valid),
      .apb_cfg_write(apb_cfg_write),
      .apb_cfg_addr (apb_cfg_addr),
      .apb_cfg_wdata(apb_cfg_wdata),
      .apb_cfg_strb (apb_cfg_strb),
      .cfg_apb_done (cfg_apb_done),
      .cfg_apb_rdata(cfg_apb_rdata),
      .cfg_apb_err  (cfg_apb_err)
  );

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
