module cs_dll_rxchk #(
    parameter integer W = 16,
    parameter integer CW = 5,
    parameter integer ACK_TIMER_W = 6
) (
    clk,
    rst_n,
    chk_ack_limit,
    chk_accept_tlp,
    chk_reset_seq,
    chk_advance,
    rxb_valid,
    rxb_sop,
    rxb_eop,
    rxb_cnt,
    rxb_data,
    rxb_seq,
    rxb_lcrc,
    rxb_edb,
    rxb_cut,
    dll_ing_valid,
    dll_ing_sop,
    dll_ing_eop,
    dll_ing_data,
    dll_ing_cnt,
    dll_ing_bad,
    ing_dll_ready,
    chk_acknak_req,
    chk_acknak_nak,
    chk_acknak_seq,
    chk_acknak_sent,
    chk_tlp_seen,
    chk_bad_tlp,
    chk_cred_valid,
    chk_cred_cls,
    chk_cred_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared field lists
  `include "cs_params.vh"
  `include "cs_tlp.vh"
  `include "cs_dll.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [ACK_TIMER_W-1:0] chk_ack_limit;
  input wire chk_accept_tlp;
  input wire chk_reset_seq;
  output wire chk_advance;
  input wire rxb_valid;
  input wire rxb_sop;
  input wire rxb_eop;
  input wire [CW-1:0] rxb_cnt;
  input wire [W*CS_DW_BITS-1:0] rxb_data;
  input wire [CS_SEQ_FIELD_W-1:0] rxb_seq;
  input wire [CS_LCRC_W-1:0] rxb_lcrc;
  input wire rxb_edb;
  input wire rxb_cut;
  output wire dll_ing_valid;
  output wire dll_ing_sop;
  output wire dll_ing_eop;
  output wire [W*CS_DW_BITS-1:0] dll_ing_data;
  output wire [CW-1:0] dll_ing_cnt;
  output wire dll_ing_bad;
  input wire ing_dll_ready;
  output wire chk_acknak_req;
  output wire chk_acknak_nak;
  output wire [CS_SEQ_W-1:0] chk_acknak_seq;
  input wire chk_acknak_sent;
  output reg chk_tlp_seen;
  output reg chk_bad_tlp;
  output reg chk_cred_valid;
  output reg [CS_CLS_W-1:0] chk_cred_cls;
  output reg [CS_FC_DATA_W-1:0] chk_cred_data;

  // received lcrc and its marks, carried beside the beat
  localparam integer SIDE_LCRC_LSB = 0;
  localparam integer SIDE_EDB_BIT = CS_LCRC_W;
  localparam integer SIDE_CUT_BIT = SIDE_EDB_BIT + 1;
  localparam integer SIDE_W = SIDE_CUT_BIT + 1;
  localparam integer TYPE_W = 5;

  wire                      pipe_valid;
  wire                      pipe_sop;
  wire                      pipe_eop;
  wire [            CW-1:0] pipe_cnt;
  wire [  W*CS_DW_BITS-1:0] pipe_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the reserved nibble only enters the lcrc
  wire [CS_SEQ_FIELD_W-1:0] pipe_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        SIDE_W-1:0] pipe_side;
  wire [     CS_LCRC_W-1:0] pipe_lcrc;
  reg                       chk_ing_open_q;
  reg                       chk_abort_q;

  assign chk_advance = (!pipe_valid || ing_dll_ready) && !chk_abort_q;

  cs_dll_lcrc #(
      .W       (W),
      .CW      (CW),
      .SIDE_W  (SIDE_W),
      .SOP_LEAD(1)
  ) u_lcrc (
      .clk          (clk),
      .rst_n        (rst_n),
      .crc_flush    (chk_reset_seq),
      .crc_advance  (chk_advance),
      .crc_in_valid (rxb_valid),
      .crc_in_sop   (rxb_sop),
      .crc_in_eop   (rxb_eop),
      .crc_in_cnt   (rxb_cnt),
      .crc_in_data  (rxb_data),
      .crc_in_seq   (rxb_seq),
      .crc_in_side  ({rxb_cut, rxb_edb, rxb_lcrc}),
      .crc_out_valid(pipe_valid),
      .crc_out_sop  (pipe_sop),
      .crc_out_eop  (pipe_eop),
      .crc_out_cnt  (pipe_cnt),
      .crc_out_data (pipe_data),
      .crc_out_seq  (pipe_seq),
      .crc_out_side (pipe_side),
      .crc_out_lcrc (pipe_lcrc)
  );

  // lcrc and sequence checks on the last beat
  reg [CS_SEQ_W-1:0] chk_next_rcv_seq_q;
  reg chk_nak_scheduled_q;
  reg [CS_SEQ_W-1:0] chk_seq_q;
  wire [CS_SEQ_W-1:0] chk_seq = pipe_sop ? pipe_seq[CS_SEQ_W-1:0] : chk_seq_q;
  wire [CS_SEQ_W-1:0] chk_distance = chk_next_rcv_seq_q - chk_seq;
  wire chk_edb = pipe_side[SIDE_EDB_BIT];
  wire [CS_LCRC_W-1:0] chk_rx_lcrc = pipe_side[SIDE_LCRC_LSB+:CS_LCRC_W];
  wire chk_nullified = chk_edb && (chk_rx_lcrc == ~pipe_lcrc);
  wire chk_crc_ok = !chk_edb && (chk_rx_lcrc == pipe_lcrc) && !(pipe_sop && pipe_cnt == 0);
  wire chk_in_seq = chk_distance == 12'd0;
  wire chk_duplicate = !chk_in_seq && (chk_distance <= 12'd2048);
  wire chk_last = pipe_valid && pipe_eop && ing_dll_ready;
  wire chk_good = chk_accept_tlp && chk_crc_ok && chk_in_seq;
  wire        chk_nak_cause = chk_accept_tlp && !chk_nullified && !(chk_crc_ok && (chk_in_seq || chk_duplicate));

  // Bad TLP counting: an out-of-sequence TLP counts only when it schedules
  // the NAK, and a TLP that a receiver error cut short and ended with EDB
  // counts as that Receiver Error alone
  wire chk_out_of_seq = chk_crc_ok && !chk_in_seq && !chk_duplicate;
  wire chk_cut = chk_edb && !chk_nullified && pipe_side[SIDE_CUT_BIT];
  wire chk_count_bad = chk_nak_cause && !(chk_out_of_seq && chk_nak_scheduled_q) && !chk_cut;

  // a tlp cut off by the link going down is closed with an empty bad beat

  assign dll_ing_valid = pipe_valid || chk_abort_q;
  assign dll_ing_sop   = pipe_sop && !chk_abort_q;
  assign dll_ing_eop   = pipe_eop || chk_abort_q;
  assign dll_ing_data  = pipe_data;
  assign dll_ing_cnt   = chk_abort_q ? {{(CW - 1) {1'b0}}, 1'b1} : pipe_cnt;
  assign dll_ing_bad   = chk_abort_q || chk_reset_seq || !chk_good;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ing_open_q <= 1'b0;
      chk_abort_q    <= 1'b0;
    end else if (chk_abort_q) begin
      if (ing_dll_ready) begin
        chk_abort_q    <= 1'b0;
        chk_ing_open_q <= 1'b0;
      end
    end else if (pipe_valid && ing_dll_ready) begin
      chk_ing_open_q <= !pipe_eop;
      chk_abort_q    <= chk_reset_seq && !pipe_eop;
    end else if (chk_reset_seq && !pipe_valid) begin
      chk_abort_q <= chk_ing_open_q;
    end
  end

  // ack and nak scheduling
  reg                   chk_nak_pend_q;
  reg                   chk_ack_pend_q;
  reg                   chk_ack_now_q;
  reg [ACK_TIMER_W-1:0] chk_ack_timer_q;

  assign chk_acknak_req = chk_nak_pend_q || chk_ack_now_q;
  assign chk_acknak_nak = chk_nak_pend_q;
  assign chk_acknak_seq = chk_next_rcv_seq_q - 12'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_next_rcv_seq_q  <= 12'd0;
      chk_nak_scheduled_q <= 1'b0;
      chk_nak_pend_q      <= 1'b0;
      chk_ack_pend_q      <= 1'b0;
      chk_ack_now_q       <= 1'b0;
      chk_ack_timer_q     <= {ACK_TIMER_W{1'b0}};
      chk_seq_q           <= 12'd0;
      chk_tlp_seen        <= 1'b0;
      chk_bad_tlp         <= 1'b0;
    end else if (chk_reset_seq) begin
      chk_next_rcv_seq_q  <= 12'd0;
      chk_nak_scheduled_q <= 1'b0;
      chk_nak_pend_q      <= 1'b0;
      chk_ack_pend_q      <= 1'b0;
      chk_ack_now_q       <= 1'b0;
      chk_ack_timer_q     <= {ACK_TIMER_W{1'b0}};
      chk_tlp_seen        <= 1'b0;
      chk_bad_tlp         <= 1'b0;
    end else begin
      if (pipe_valid && pipe_sop && ing_dll_ready) chk_seq_q <= pipe_seq[CS_SEQ_W-1:0];
      chk_tlp_seen <= chk_last && chk_accept_tlp && chk_crc_ok;
      chk_bad_tlp  <= chk_last && chk_count_bad;

      if (chk_last && chk_good) begin
        chk_next_rcv_seq_q  <= chk_next_rcv_seq_q + 12'd1;
        chk_nak_scheduled_q <= 1'b0;
      end else if (chk_last && chk_nak_cause && !chk_nak_scheduled_q) begin
        chk_nak_scheduled_q <= 1'b1;
      end

      if (chk_acknak_sent) begin
        chk_nak_pend_q  <= 1'b0;
        chk_ack_pend_q  <= 1'b0;
        chk_ack_now_q   <= 1'b0;
        chk_ack_timer_q <= {ACK_TIMER_W{1'b0}};
      end else if (chk_ack_pend_q) begin
        if (chk_ack_timer_q >= chk_ack_limit) chk_ack_now_q <= 1'b1;
        else chk_ack_timer_q <= chk_ack_timer_q + 1'b1;
      end

      // A TLP checked in the cycle an ACK or NAK leaves still owes its own,
      // because the one that left carried the older NEXT_RCV_SEQ.
      if (chk_last && chk_nak_cause && !chk_nak_scheduled_q) chk_nak_pend_q <= 1'b1;
      if (chk_last && chk_good) chk_nak_pend_q <= 1'b0;
      if (chk_last && chk_accept_tlp && chk_crc_ok && (chk_in_seq || chk_duplicate))
        chk_ack_pend_q <= 1'b1;
      if (chk_last && chk_accept_tlp && chk_crc_ok && chk_duplicate) chk_ack_now_q <= 1'b1;
    end
  end

  // credits of accepted tlps, for the receive fifo bound
  // header fields kept for the last beat: data bit of fmt, type and length
  localparam integer HDR_TYPE_LSB = CS_LEN_W;
  localparam integer HDR_DATA_BIT = HDR_TYPE_LSB + TYPE_W;
  localparam integer HDR_W = HDR_DATA_BIT + 1;
  reg [HDR_W-1:0] chk_hdr_q;
  wire [HDR_W-1:0] chk_hdr_now = {
    pipe_data[CS_H0_FMT_LSB+1],
    pipe_data[CS_H0_TYPE_LSB+:TYPE_W],
    pipe_data[CS_H0_LEN_LSB+:CS_LEN_W]
  };
  wire [HDR_W-1:0] chk_hdr = pipe_sop ? chk_hdr_now : chk_hdr_q;
  wire chk_has_data = chk_hdr[HDR_DATA_BIT];
  wire [TYPE_W-1:0] chk_type = chk_hdr[HDR_TYPE_LSB+:TYPE_W];
  wire [CS_LEN_W-1:0] chk_len = chk_hdr[0+:CS_LEN_W];
  wire chk_is_cpl = chk_type[TYPE_W-1:1] == CS_TYPE_CPL[TYPE_W-1:1];
  wire chk_is_posted = (chk_type[TYPE_W-1:TYPE_W-2] == CS_TYPE_MSG_HI) || (chk_has_data && chk_type == CS_TYPE_MEM);

  always @(posedge clk) begin
    if (pipe_valid && pipe_sop && ing_dll_ready) chk_hdr_q <= chk_hdr_now;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cred_valid <= 1'b0;
      chk_cred_cls   <= 2'd0;
      chk_cred_data  <= 12'd0;
    end else begin
      chk_cred_valid <= chk_last && chk_good;
      chk_cred_cls <= chk_is_cpl ? CS_CLS_CPL[1:0] : chk_is_posted ? CS_CLS_P[1:0] : CS_CLS_NP[1:0];
      chk_cred_data  <= !chk_has_data ? 12'd0 : (chk_len == 10'd0) ? 12'd256 : ({2'b00, chk_len} + 12'd3) >> 2;
    end
  end

endmodule
