module cs_dll #(
    parameter integer W = 16,
    parameter integer IS_UP = 0,
    parameter integer RB_DW = 256 * W,
    parameter integer RX_HDR_CAP = 3 * W / 2,
    parameter integer RX_DATA_CAP = 15 * W / 2,
    parameter integer ACK_LAT_128 = (W == 32) ? 144 : 163,
    parameter integer ACK_LAT_256 = (W == 32) ? 168 : 203,
    parameter integer ACK_LAT_512 = 182,
    parameter integer ACK_PIPE = 10,
    parameter integer REPLAY_LIMIT = 5000,
    parameter integer FC_TIMER = 4096,
    parameter integer CW = $clog2(W) + 1
) (
    clk,
    rst_n,
    rx_valid,
    rx_data,
    rx_dw_valid,
    rx_sop,
    rx_dllp,
    rx_eop,
    rx_edb,
    rx_err,
    link_retrain,
    tx_valid,
    tx_ready,
    tx_data,
    tx_dw_valid,
    tx_sop,
    tx_dllp,
    tx_eop,
    tx_edb,
    link_up,
    dl_down,
    retrain_req,
    dll_ing_valid,
    dll_ing_sop,
    dll_ing_eop,
    dll_ing_data,
    dll_ing_cnt,
    dll_ing_bad,
    ing_dll_ready,
    egr_dll_valid,
    egr_dll_sop,
    egr_dll_eop,
    egr_dll_data,
    egr_dll_cnt,
    egr_dll_nullify,
    dll_egr_ready,
    dll_egr_commit,
    dll_egr_active,
    dll_cred_fc_valid,
    dll_cred_fc_init,
    dll_cred_fc_cls,
    dll_cred_fc_hdr,
    dll_cred_fc_data,
    dll_cred_dl_active,
    cred_dll_adv_hdr,
    cred_dll_adv_data,
    cred_dll_upd_req,
    fo_dll_hold,
    fo_dll_rd_start,
    dll_fo_rd_valid,
    dll_fo_rd_sop,
    dll_fo_rd_eop,
    dll_fo_rd_data,
    dll_fo_rd_cnt,
    dll_fo_rd_bad,
    dll_fo_rd_lost,
    fo_dll_rd_ready,
    dll_fo_rd_done,
    fo_dll_purge,
    fo_dll_resume,
    fo_dll_free,
    dll_fo_unacked,
    dll_fo_split,
    dll_rply_empty,
    dll_fo_seq_next,
    dll_fo_seq_acked,
    dll_rx_drained,
    dll_link_down_req,
    cfg_dll_mps,
    dll_err_evt
);

  /* verilator lint_off UNUSEDPARAM */  // shared field lists
  `include "cs_params.vh"
  `include "cs_err.vh"
  `include "cs_dllp.vh"
  `include "cs_dll.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // mac receive
  input wire rx_valid;
  input wire [W*CS_DW_BITS-1:0] rx_data;
  /* verilator lint_off UNUSEDSIGNAL */  // framing follows the sop, dllp and eop marks
  input wire [W-1:0] rx_dw_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [W/CS_SEG_DW-1:0] rx_sop;
  input wire [W/CS_SEG_DW-1:0] rx_dllp;
  input wire [W-1:0] rx_eop;
  input wire [W-1:0] rx_edb;
  input wire rx_err;
  input wire link_retrain;

  // mac transmit
  output wire tx_valid;
  input wire tx_ready;
  output wire [W*CS_DW_BITS-1:0] tx_data;
  output wire [W-1:0] tx_dw_valid;
  output wire [W/CS_SEG_DW-1:0] tx_sop;
  output wire [W/CS_SEG_DW-1:0] tx_dllp;
  output wire [W-1:0] tx_eop;
  output wire [W-1:0] tx_edb;

  // link
  input wire link_up;
  output wire dl_down;
  output wire retrain_req;

  // ingress
  output wire dll_ing_valid;
  output wire dll_ing_sop;
  output wire dll_ing_eop;
  output wire [W*CS_DW_BITS-1:0] dll_ing_data;
  output wire [CW-1:0] dll_ing_cnt;
  output wire dll_ing_bad;
  input wire ing_dll_ready;

  // egress
  input wire egr_dll_valid;
  input wire egr_dll_sop;
  input wire egr_dll_eop;
  input wire [W*CS_DW_BITS-1:0] egr_dll_data;
  input wire [CW-1:0] egr_dll_cnt;
  input wire egr_dll_nullify;
  output wire dll_egr_ready;
  output wire dll_egr_commit;
  output wire dll_egr_active;

  // credit manager
  output wire dll_cred_fc_valid;
  output wire dll_cred_fc_init;
  output wire [CS_CLS_W-1:0] dll_cred_fc_cls;
  output wire [CS_FC_HDR_W-1:0] dll_cred_fc_hdr;
  output wire [CS_FC_DATA_W-1:0] dll_cred_fc_data;
  output wire dll_cred_dl_active;
  input wire [CS_NUM_CLS*CS_FC_HDR_W-1:0] cred_dll_adv_hdr;
  input wire [CS_NUM_CLS*CS_FC_DATA_W-1:0] cred_dll_adv_data;
  input wire [CS_NUM_CLS-1:0] cred_dll_upd_req;

  // failover read port
  input wire fo_dll_hold;
  input wire fo_dll_rd_start;
  output wire dll_fo_rd_valid;
  output wire dll_fo_rd_sop;
  output wire dll_fo_rd_eop;
  output wire [W*CS_DW_BITS-1:0] dll_fo_rd_data;
  output wire [CW-1:0] dll_fo_rd_cnt;
  output wire dll_fo_rd_bad;
  output wire dll_fo_rd_lost;
  input wire fo_dll_rd_ready;
  output wire dll_fo_rd_done;
  input wire fo_dll_purge;
  input wire fo_dll_resume;
  input wire fo_dll_free;
  output wire dll_fo_unacked;
  output wire dll_fo_split;
  output wire dll_rply_empty;
  // sequence numbers of the next tlp and of the last one acknowledged
  output wire [CS_SEQ_W-1:0] dll_fo_seq_next;
  output wire [CS_SEQ_W-1:0] dll_fo_seq_acked;
  output wire dll_rx_drained;
  output wire dll_link_down_req;

  // configuration
  input wire [CS_MPS_ENC_W-1:0] cfg_dll_mps;

  // error events
  output reg [CS_EVT_W-1:0] dll_err_evt;

  localparam integer S = W / 4;
  localparam integer SYM_PER_CYCLE = 5;

  // The timer stops short by the longest wait of an ACK in the packer: the
  // beats of a full-size TLP just started, three cycles before the ACK moves
  // the next TLP start, and one cycle for a start held to the next beat.
  localparam integer DLLP_WAIT = 4;
  localparam integer ACK_WAIT_128 = (CS_HDR_MAX_DW + 1 + 32 + W - 1) / W + DLLP_WAIT;
  localparam integer ACK_WAIT_256 = (CS_HDR_MAX_DW + 1 + 64 + W - 1) / W + DLLP_WAIT;
  localparam integer ACK_WAIT_512 = (CS_HDR_MAX_DW + 1 + 128 + W - 1) / W + DLLP_WAIT;
  localparam integer ACK_LIMIT_128 = ACK_LAT_128 / SYM_PER_CYCLE - ACK_PIPE - ACK_WAIT_128;
  localparam integer ACK_LIMIT_256 = ACK_LAT_256 / SYM_PER_CYCLE - ACK_PIPE - ACK_WAIT_256;
  localparam integer ACK_LIMIT_512 = ACK_LAT_512 / SYM_PER_CYCLE - ACK_PIPE - ACK_WAIT_512;
  localparam integer ACK_LIMIT_MAX = (ACK_LIMIT_256 > ACK_LIMIT_512) ? ACK_LIMIT_256 : ACK_LIMIT_512;
  localparam integer ACK_TIMER_W = $clog2(ACK_LIMIT_MAX + 1);
  localparam integer RXF_SEGS = 3 * (2 * RX_HDR_CAP + RX_DATA_CAP) + 2 * S;
  localparam integer RXF_ROW_AW = $clog2((RXF_SEGS + S - 1) / S);

  wire                      ctl_active;
  wire                      ctl_init2;
  wire                      ctl_flush;
  wire                      ctl_rp_clear;
  wire                      ctl_rp_keep;
  wire                      ctl_surprise_down;

  // receive fifo and extractor
  wire                      rxb_valid;
  wire                      rxb_sop;
  wire                      rxb_eop;
  wire [            CW-1:0] rxb_cnt;
  wire [  W*CS_DW_BITS-1:0] rxb_data;
  wire [CS_SEQ_FIELD_W-1:0] rxb_seq;
  wire [     CS_LCRC_W-1:0] rxb_lcrc;
  wire                      rxb_edb;
  wire                      rxb_cut;
  wire [             S-1:0] rxb_dllp_valid;
  wire [   S*CS_DLLP_W-1:0] rxb_dllp_data;
  wire                      rxb_empty;
  wire                      rxb_overflow;
  wire                      chk_advance;

  // receive drain after DL-down
  localparam integer RX_QUIET = 3;
  localparam integer RX_QUIET_LAST_INT = RX_QUIET - 1;
  localparam [1:0] RX_QUIET_LAST = RX_QUIET_LAST_INT[1:0];
  reg        rx_checking_q;
  reg        rx_flushed_q;
  reg  [1:0] rx_quiet_q;
  wire       rx_flush;
  wire       rx_draining;

  // TLPs that had fully arrived when link_up fell are still checked and
  // passed on, because the failover takes every completion received before
  // DL-down as delivered. The receive side is flushed, closing a cut-off TLP
  // bad, once the extractor and the LCRC pipeline have been quiet for
  // RX_QUIET cycles.
  assign rx_flush = ctl_flush && (rx_flushed_q || !rx_checking_q);
  assign rx_draining = ctl_flush && !rx_flush;
  assign dll_rx_drained = rx_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_checking_q <= 1'b0;
      rx_flushed_q  <= 1'b1;
      rx_quiet_q    <= 2'd0;
    end else if (!ctl_flush) begin
      rx_checking_q <= ctl_init2;
      rx_flushed_q  <= 1'b0;
      rx_quiet_q    <= 2'd0;
    end else if (!rx_flush) begin
      if (rxb_valid || dll_ing_valid) rx_quiet_q <= 2'd0;
      else if (rx_quiet_q == RX_QUIET_LAST) rx_flushed_q <= 1'b1;
      else rx_quiet_q <= rx_quiet_q + 2'd1;
    end
  end

  cs_dll_rxbuf #(
      .W     (W),
      .CW    (CW),
      .ROW_AW(RXF_ROW_AW)
  ) u_rxbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .rxb_enable    (link_up),
      .rxb_flush     (rx_flush),
      .rx_valid      (rx_valid),
      .rx_data       (rx_data),
      .rx_sop        (rx_sop),
      .rx_dllp       (rx_dllp),
      .rx_eop        (rx_eop),
      .rx_edb        (rx_edb),
      .rx_err        (rx_err),
      .rxb_advance   (chk_advance),
      .rxb_valid     (rxb_valid),
      .rxb_sop       (rxb_sop),
      .rxb_eop       (rxb_eop),
      .rxb_cnt       (rxb_cnt),
      .rxb_data      (rxb_data),
      .rxb_seq       (rxb_seq),
      .rxb_lcrc      (rxb_lcrc),
      .rxb_edb       (rxb_edb),
      .rxb_cut       (rxb_cut),
      .rxb_dllp_valid(rxb_dllp_valid),
      .rxb_dllp_data (rxb_dllp_data),
      .rxb_empty     (rxb_empty),
      .rxb_overflow  (rxb_overflow)
  );

  // ack latency for the max payload size in force
  reg [ACK_TIMER_W-1:0] chk_ack_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_ack_limit_q <= ACK_LIMIT_128[ACK_TIMER_W-1:0];
    else if (cfg_dll_mps == CS_MPS_ENC_128) chk_ack_limit_q <= ACK_LIMIT_128[ACK_TIMER_W-1:0];
    else if (cfg_dll_mps == CS_MPS_ENC_256) chk_ack_limit_q <= ACK_LIMIT_256[ACK_TIMER_W-1:0];
    else chk_ack_limit_q <= ACK_LIMIT_512[ACK_TIMER_W-1:0];
  end

  // tlp checks
  wire                    chk_acknak_req;
  wire                    chk_acknak_nak;
  wire [    CS_SEQ_W-1:0] chk_acknak_seq;
  wire                    chk_acknak_sent;
  wire                    chk_tlp_seen;
  wire                    chk_bad_tlp;
  wire                    chk_cred_valid;
  wire [    CS_CLS_W-1:0] chk_cred_cls;
  wire [CS_FC_DATA_W-1:0] chk_cred_data;

  cs_dll_rxchk #(
      .W          (W),
      .CW         (CW),
      .ACK_TIMER_W(ACK_TIMER_W)
  ) u_rxchk (
      .clk            (clk),
      .rst_n          (rst_n),
      .chk_ack_limit  (chk_ack_limit_q),
      .chk_accept_tlp (ctl_init2 || rx_draining),
      .chk_reset_seq  (rx_flush),
      .chk_advance    (chk_advance),
      .rxb_valid      (rxb_valid),
      .rxb_sop        (rxb_sop),
      .rxb_eop        (rxb_eop),
      .rxb_cnt        (rxb_cnt),
      .rxb_data       (rxb_data),
      .rxb_seq        (rxb_seq),
      .rxb_lcrc       (rxb_lcrc),
      .rxb_edb        (rxb_edb),
      .rxb_cut        (rxb_cut),
      .dll_ing_valid  (dll_ing_valid),
      .dll_ing_sop    (dll_ing_sop),
      .dll_ing_eop    (dll_ing_eop),
      .dll_ing_data   (dll_ing_data),
      .dll_ing_cnt    (dll_ing_cnt),
      .dll_ing_bad    (dll_ing_bad),
      .ing_dll_ready  (ing_dll_ready),
      .chk_acknak_req (chk_acknak_req),
      .chk_acknak_nak (chk_acknak_nak),
      .chk_acknak_seq (chk_acknak_seq),
      .chk_acknak_sent(chk_acknak_sent),
      .chk_tlp_seen   (chk_tlp_seen),
      .chk_bad_tlp    (chk_bad_tlp),
      .chk_cred_valid (chk_cred_valid),
      .chk_cred_cls   (chk_cred_cls),
      .chk_cred_data  (chk_cred_data)
  );

  // received dllps
  wire                    dpr_acknak_valid;
  wire                    dpr_acknak_nak;
  wire [    CS_SEQ_W-1:0] dpr_acknak_seq;
  wire                    dpr_fc_valid;
  wire [CS_FC_KIND_W-1:0] dpr_fc_kind;
  wire [    CS_CLS_W-1:0] dpr_fc_cls;
  wire [ CS_FC_HDR_W-1:0] dpr_fc_hdr;
  wire [CS_FC_DATA_W-1:0] dpr_fc_data;
  wire                    dpr_bad;

  cs_dll_dllprx #(
      .S(S)
  ) u_dllprx (
      .clk             (clk),
      .rst_n           (rst_n),
      .dpr_enable      (!ctl_flush),
      .rxb_dllp_valid  (rxb_dllp_valid),
      .rxb_dllp_data   (rxb_dllp_data),
      .dpr_acknak_valid(dpr_acknak_valid),
      .dpr_acknak_nak  (dpr_acknak_nak),
      .dpr_acknak_seq  (dpr_acknak_seq),
      .dpr_fc_valid    (dpr_fc_valid),
      .dpr_fc_kind     (dpr_fc_kind),
      .dpr_fc_cls      (dpr_fc_cls),
      .dpr_fc_hdr      (dpr_fc_hdr),
      .dpr_fc_data     (dpr_fc_data),
      .dpr_bad         (dpr_bad)
  );

  // link state and dllp scheduling
  wire                      tx_dllp_req;
  wire [CS_DLLP_BODY_W-1:0] tx_dllp_body;
  wire                      tx_dllp_sent;

  cs_dll_ctl #(
      .IS_UP     (IS_UP),
      .HDR_CAP   (RX_HDR_CAP),
      .DATA_CAP  (RX_DATA_CAP),
      .FC_TIMER  (FC_TIMER),
      .INITFC_GAP(16)
  ) u_ctl (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_up          (link_up),
      .dl_down          (dl_down),
      .ctl_active       (ctl_active),
      .ctl_init2        (ctl_init2),
      .ctl_flush        (ctl_flush),
      .ctl_rp_clear     (ctl_rp_clear),
      .ctl_rp_keep      (ctl_rp_keep),
      .rxb_empty        (rxb_empty),
      .fo_dll_hold      (fo_dll_hold),
      .fo_dll_purge     (fo_dll_purge),
      .fo_dll_resume    (fo_dll_resume && IS_UP != 0),
      .dpr_fc_valid     (dpr_fc_valid),
      .dpr_fc_kind      (dpr_fc_kind),
      .dpr_fc_cls       (dpr_fc_cls),
      .dpr_fc_hdr       (dpr_fc_hdr),
      .dpr_fc_data      (dpr_fc_data),
      .chk_tlp_seen     (chk_tlp_seen),
      .chk_cred_valid   (chk_cred_valid),
      .chk_cred_cls     (chk_cred_cls),
      .chk_cred_data    (chk_cred_data),
      .chk_acknak_req   (chk_acknak_req),
      .chk_acknak_nak   (chk_acknak_nak),
      .chk_acknak_seq   (chk_acknak_seq),
      .chk_acknak_sent  (chk_acknak_sent),
      .dll_cred_fc_valid(dll_cred_fc_valid),
      .dll_cred_fc_init (dll_cred_fc_init),
      .dll_cred_fc_cls  (dll_cred_fc_cls),
      .dll_cred_fc_hdr  (dll_cred_fc_hdr),
      .dll_cred_fc_data (dll_cred_fc_data),
      .cred_dll_adv_hdr (cred_dll_adv_hdr),
      .cred_dll_adv_data(cred_dll_adv_data),
      .cred_dll_upd_req (cred_dll_upd_req),
      .tx_dllp_req      (tx_dllp_req),
      .tx_dllp_body     (tx_dllp_body),
      .tx_dllp_sent     (tx_dllp_sent),
      .ctl_surprise_down(ctl_surprise_down)
  );

  assign dll_egr_active     = ctl_active;
  assign dll_cred_dl_active = ctl_active;

  // replay buffer
  wire [    CS_SEQ_W-1:0] rp_next_seq;
  wire [CS_RB_FREE_W-1:0] rp_free;
  wire                    rp_window_ok;
  wire                    rp_empty;
  wire                    rp_held;
  wire                    rp_split;
  wire                    rp_fo_lost;
  wire                    rp_egr_open;
  wire                    rp_replay_busy;
  wire                    rp_wr_valid;
  wire                    rp_wr_eop;
  wire [          CW-1:0] rp_wr_cnt;
  wire [W*CS_DW_BITS-1:0] rp_wr_data;
  wire                    rp_wr_nullify;
  wire                    rp_out_valid;
  wire                    rp_out_sop;
  wire                    rp_out_eop;
  wire [          CW-1:0] rp_out_cnt;
  wire [W*CS_DW_BITS-1:0] rp_out_data;
  wire [    CS_SEQ_W-1:0] rp_out_seq;
  wire                    rp_out_nullify;
  wire                    rp_out_take;
  wire                    rp_evt_timeout;
  wire                    rp_evt_rollover;
  wire                    rp_evt_replay;
  wire                    rp_evt_dlp;
  wire                    rp_evt_sbe;
  wire                    rp_evt_dbe;
  wire                    fo_valid;
  wire                    fo_done;

  cs_dll_rply #(
      .W           (W),
      .CW          (CW),
      .RB_DW       (RB_DW),
      .REPLAY_LIMIT(REPLAY_LIMIT),
      .RESERVE_DW  (IS_UP != 0 ? CS_HDR_MAX_DW + CS_MPS_MAX_DW + 1 : 0)
  ) u_rply (
      .clk            (clk),
      .rst_n          (rst_n),
      .rp_clear       (ctl_rp_clear),
      .rp_keep        (ctl_rp_keep),
      .rp_link_active (ctl_active),
      .rp_link_retrain(link_retrain),
      .rp_wr_valid    (rp_wr_valid),
      .rp_wr_eop      (rp_wr_eop),
      .rp_wr_cnt      (rp_wr_cnt),
      .rp_wr_data     (rp_wr_data),
      .rp_wr_nullify  (rp_wr_nullify),
      .rp_next_seq    (rp_next_seq),
      .rp_free        (rp_free),
      .rp_window_ok   (rp_window_ok),
      .rp_acked_seq   (dll_fo_seq_acked),
      .rp_commit      (dll_egr_commit),
      .rp_empty       (rp_empty),
      .rp_held        (rp_held),
      .rp_an_valid    (dpr_acknak_valid),
      .rp_an_nak      (dpr_acknak_nak),
      .rp_an_seq      (dpr_acknak_seq),
      .rp_egr_open    (rp_egr_open),
      .rp_replay_busy (rp_replay_busy),
      .rp_out_valid   (rp_out_valid),
      .rp_out_sop     (rp_out_sop),
      .rp_out_eop     (rp_out_eop),
      .rp_out_cnt     (rp_out_cnt),
      .rp_out_data    (rp_out_data),
      .rp_out_seq     (rp_out_seq),
      .rp_out_nullify (rp_out_nullify),
      .rp_out_take    (rp_out_take),
      .fo_dll_rd_start(fo_dll_rd_start && IS_UP != 0),
      .dll_fo_rd_valid(fo_valid),
      .dll_fo_rd_sop  (dll_fo_rd_sop),
      .dll_fo_rd_eop  (dll_fo_rd_eop),
      .dll_fo_rd_data (dll_fo_rd_data),
      .dll_fo_rd_cnt  (dll_fo_rd_cnt),
      .dll_fo_rd_bad  (dll_fo_rd_bad),
      .dll_fo_rd_lost (rp_fo_lost),
      .fo_dll_rd_ready(fo_dll_rd_ready),
      .dll_fo_rd_done (fo_done),
      .fo_dll_free    (fo_dll_free && IS_UP != 0),
      .rp_split       (rp_split),
      .rp_evt_timeout (rp_evt_timeout),
      .rp_evt_rollover(rp_evt_rollover),
      .rp_evt_replay  (rp_evt_replay),
      .rp_evt_dlp     (rp_evt_dlp),
      .rp_evt_sbe     (rp_evt_sbe),
      .rp_evt_dbe     (rp_evt_dbe),
      .rp_retrain     (retrain_req),
      .rp_link_fail   (dll_link_down_req)
  );

  assign dll_fo_rd_valid = fo_valid && IS_UP != 0;
  assign dll_fo_rd_done  = fo_done && IS_UP != 0;
  assign dll_fo_unacked  = rp_held || (!rp_empty && dl_down);
  assign dll_rply_empty  = rp_empty && !rp_held;
  assign dll_fo_rd_lost  = rp_fo_lost && IS_UP != 0;
  assign dll_fo_split    = rp_split && IS_UP != 0;
  assign dll_fo_seq_next = rp_next_seq;

  // transmit
  cs_dll_tx #(
      .W (W),
      .CW(CW)
  ) u_tx (
      .clk            (clk),
      .rst_n          (rst_n),
      .tx_flush       (ctl_flush),
      .tx_active      (ctl_active),
      .egr_dll_valid  (egr_dll_valid),
      .egr_dll_sop    (egr_dll_sop),
      .egr_dll_eop    (egr_dll_eop),
      .egr_dll_data   (egr_dll_data),
      .egr_dll_cnt    (egr_dll_cnt),
      .egr_dll_nullify(egr_dll_nullify),
      .dll_egr_ready  (dll_egr_ready),
      .rp_next_seq    (rp_next_seq),
      .rp_acked_seq   (dll_fo_seq_acked),
      .rp_free        (rp_free),
      .rp_window_ok   (rp_window_ok),
      .rp_held        (rp_held),
      .rp_replay_busy (rp_replay_busy),
      .rp_egr_open    (rp_egr_open),
      .rp_wr_valid    (rp_wr_valid),
      .rp_wr_eop      (rp_wr_eop),
      .rp_wr_cnt      (rp_wr_cnt),
      .rp_wr_data     (rp_wr_data),
      .rp_wr_nullify  (rp_wr_nullify),
      .rp_out_valid   (rp_out_valid),
      .rp_out_sop     (rp_out_sop),
      .rp_out_eop     (rp_out_eop),
      .rp_out_cnt     (rp_out_cnt),
      .rp_out_data    (rp_out_data),
      .rp_out_seq     (rp_out_seq),
      .rp_out_nullify (rp_out_nullify),
      .rp_out_take    (rp_out_take),
      .tx_dllp_req    (tx_dllp_req),
      .tx_dllp_body   (tx_dllp_body),
      .tx_dllp_sent   (tx_dllp_sent),
      .tx_valid       (tx_valid),
      .tx_ready       (tx_ready),
      .tx_data        (tx_data),
      .tx_dw_valid    (tx_dw_valid),
      .tx_sop         (tx_sop),
      .tx_dllp        (tx_dllp),
      .tx_eop         (tx_eop),
      .tx_edb         (tx_edb)
  );

  // error events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dll_err_evt <= {CS_EVT_W{1'b0}};
    end else begin
      dll_err_evt                         <= {CS_EVT_W{1'b0}};
      dll_err_evt[CS_EVT_BAD_TLP]         <= chk_bad_tlp;
      dll_err_evt[CS_EVT_BAD_DLLP]        <= dpr_bad;
      dll_err_evt[CS_EVT_REPLAY_TIMEOUT]  <= rp_evt_timeout;
      dll_err_evt[CS_EVT_REPLAY_ROLLOVER] <= rp_evt_rollover;
      dll_err_evt[CS_EVT_REPLAY]          <= rp_evt_replay;
      dll_err_evt[CS_EVT_RX_ERR]          <= rx_err && link_up;
      dll_err_evt[CS_EVT_DLP]             <= rp_evt_dlp;
      dll_err_evt[CS_EVT_SURPRISE_DOWN]   <= ctl_surprise_down;
      dll_err_evt[CS_EVT_RX_OVERFLOW]     <= rxb_overflow;
      dll_err_evt[CS_EVT_SECDED_SBE]      <= rp_evt_sbe;
      dll_err_evt[CS_EVT_COR_INTERNAL]    <= rp_evt_sbe;
      dll_err_evt[CS_EVT_SECDED_DBE]      <= rp_evt_dbe;
      dll_err_evt[CS_EVT_UNC_INTERNAL]    <= rp_evt_dbe;
    end
  end

endmodule
