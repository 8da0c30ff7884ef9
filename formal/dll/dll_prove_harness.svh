    input logic          clk,
    input logic          rst_n,
    input logic          tx_flush,
    input logic          tx_active,
    input logic          egr_dll_valid,
    input logic          egr_dll_sop,
    input logic          egr_dll_eop,
    input logic [ 127:0] egr_dll_data,
    input logic [   2:0] egr_dll_cnt,
    input logic          egr_dll_nullify,
    input logic          tx_dllp_req,
    input logic [  31:0] tx_dllp_body,
    input logic          tx_ready,
    input logic          rp_clear,
    input logic          rp_keep,
    input logic          rp_link_active,
    input logic          rp_link_retrain,
    input logic          rp_an_valid,
    input logic          rp_an_nak,
    input logic [  11:0] rp_an_seq,
    input logic          fo_dll_rd_start,
    input logic          fo_dll_rd_ready,
    input logic          fo_dll_free
);

  localparam integer W = 4;
  localparam integer CW = 3;

  logic          dll_egr_ready;
  logic [  11:0] rp_next_seq;
  logic [  11:0] rp_acked_seq;
  logic [  13:0] rp_free;
  logic          rp_window_ok;
  logic          rp_replay_busy;
  logic          rp_egr_open;
  logic          rp_wr_valid;
  logic          rp_wr_eop;
  logic [CW-1:0] rp_wr_cnt;
  logic [ 127:0] rp_wr_data;
  logic          rp_wr_nullify;
  logic          rp_out_valid;
  logic          rp_out_sop;
  logic          rp_out_eop;
  logic [CW-1:0] rp_out_cnt;
  logic [ 127:0] rp_out_data;
  logic [  11:0] rp_out_seq;
  logic          rp_out_nullify;
  logic          rp_out_take;
  logic          tx_dllp_sent;
  logic          tx_valid;
  logic [ 127:0] tx_data;
  logic [   3:0] tx_dw_valid;
  logic [   0:0] tx_sop;
  logic [   0:0] tx_dllp;
  logic [   3:0] tx_eop;
  logic [   3:0] tx_edb;
  logic          rp_commit;
  logic          rp_empty;
  logic          rp_held;
  logic          dll_fo_rd_valid;
  logic          dll_fo_rd_sop;
  logic          dll_fo_rd_eop;
  logic [ 127:0] dll_fo_rd_data;
  logic [CW-1:0] dll_fo_rd_cnt;
  logic          dll_fo_rd_bad;
  logic          dll_fo_rd_done;
  logic          rp_evt_timeout;
  logic          rp_evt_rollover;
  logic          rp_evt_replay;
  logic          rp_evt_dlp;
  logic          rp_evt_sbe;
  logic          rp_evt_dbe;
  logic          rp_retrain;
  logic          rp_link_fail;
  logic          dll_fo_rd_lost;
  logic          rp_split;

  cs_dll_tx #(
      .W (W),
      .CW(CW)
  ) u_tx (.*);

  cs_dll_rply #(
      .W            (W),
      .CW           (CW),
      .RB_DW        (64),
      .REPLAY_LIMIT (20),
      .RETRAIN_WAIT (2),
      .RETRAIN_LIMIT(8)
  ) u_rply (.*);

  // reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // the link control clears or keeps the buffer only while the link is
  // down, and keeps it only once it is frozen and its link range is empty
  always_comb begin
    assume (tx_active == rp_link_active);
    if (rp_clear || rp_keep) assume (!rp_link_active && !(rp_clear && rp_keep));
    if (rp_keep) assume (!u_rply.rp_freeze_due && rp_empty);
  end
