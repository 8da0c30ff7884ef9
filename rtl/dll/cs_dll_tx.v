module cs_dll_tx #(
    parameter integer W  = 16,
    parameter integer CW = 5
) (
    clk,
    rst_n,
    tx_flush,
    tx_active,
    egr_dll_valid,
    egr_dll_sop,
    egr_dll_eop,
    egr_dll_data,
    egr_dll_cnt,
    egr_dll_nullify,
    dll_egr_ready,
    rp_next_seq,
    rp_acked_seq,
    rp_free,
    rp_window_ok,
    rp_held,
    rp_replay_busy,
    rp_egr_open,
    rp_wr_valid,
    rp_wr_eop,
    rp_wr_cnt,
    rp_wr_data,
    rp_wr_nullify,
    rp_out_valid,
    rp_out_sop,
    rp_out_eop,
    rp_out_cnt,
    rp_out_data,
    rp_out_seq,
    rp_out_nullify,
    rp_out_take,
    tx_dllp_req,
    tx_dllp_body,
    tx_dllp_sent,
    tx_valid,
    tx_ready,
    tx_data,
    tx_dw_valid,
    tx_sop,
    tx_dllp,
    tx_eop,
    tx_edb
);

  /* verilator lint_off UNUSEDPARAM */  // shared field lists
  `include "cs_params.vh"
  `include "cs_tlp.vh"
  `include "cs_dllp.vh"
  `include "cs_dll.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire tx_flush;
  input wire tx_active;

  // egress
  input wire egr_dll_valid;
  input wire egr_dll_sop;
  input wire egr_dll_eop;
  input wire [W*CS_DW_BITS-1:0] egr_dll_data;
  input wire [CW-1:0] egr_dll_cnt;
  input wire egr_dll_nullify;
  output wire dll_egr_ready;

  // replay buffer
  input wire [CS_SEQ_W-1:0] rp_next_seq;
  input wire [CS_SEQ_W-1:0] rp_acked_seq;
  input wire [CS_RB_FREE_W-1:0] rp_free;
  input wire rp_window_ok;
  input wire rp_held;
  input wire rp_replay_busy;
  output wire rp_egr_open;
  output wire rp_wr_valid;
  output wire rp_wr_eop;
  output wire [CW-1:0] rp_wr_cnt;
  output wire [W*CS_DW_BITS-1:0] rp_wr_data;
  output wire rp_wr_nullify;
  input wire rp_out_valid;
  input wire rp_out_sop;
  input wire rp_out_eop;
  input wire [CW-1:0] rp_out_cnt;
  input wire [W*CS_DW_BITS-1:0] rp_out_data;
  input wire [CS_SEQ_W-1:0] rp_out_seq;
  input wire rp_out_nullify;
  output wire rp_out_take;

  // dllps
  input wire tx_dllp_req;
  input wire [CS_DLLP_BODY_W-1:0] tx_dllp_body;
  output wire tx_dllp_sent;

  // mac
  output reg tx_valid;
  input wire tx_ready;
  output reg [W*CS_DW_BITS-1:0] tx_data;
  output reg [W-1:0] tx_dw_valid;
  output reg [W/CS_SEG_DW-1:0] tx_sop;
  output reg [W/CS_SEG_DW-1:0] tx_dllp;
  output reg [W-1:0] tx_eop;
  output reg [W-1:0] tx_edb;

  localparam [CS_DLLP_CRC_ROWS_W-1:0] DLLP_CRC_ROWS = dllp_crc_rows({CS_DLLP_BODY_W{1'b0}});
  localparam [CS_DLLP_BODY_W-1:0] DLLP_CRC_ZERO = dllp_crc_dword({CS_DLLP_BODY_W{1'b0}});

  localparam integer S = W / 4;
  localparam integer M = 2 * W + 2;
  localparam integer PB = W + 2;
  localparam integer POS_W = $clog2(M + 1);
  localparam [POS_W-1:0] BEAT_POS = W[POS_W-1:0];
  localparam [POS_W-1:0] SEG_POS = 4;
  localparam [POS_W-1:0] ROUND_UP = 3;
  localparam [POS_W-1:0] SEG_MASK = ~ROUND_UP;

  integer seg;

  // input stage, fed by the egress or the replay reader
  wire tx_advance;
  reg x0_valid_q;
  reg x0_new_q;
  reg x0_sop_q;
  reg x0_eop_q;
  reg [CW-1:0] x0_cnt_q;
  reg [W*CS_DW_BITS-1:0] x0_data_q;
  reg [CS_SEQ_W-1:0] x0_seq_q;
  reg x0_nullify_q;
  reg tx_egr_open_q;
  reg tx_sink_q;

  wire [1:0] egr_fmt = egr_dll_data[CS_H0_FMT_LSB+:2];
  wire [CS_LEN_W-1:0] egr_len = egr_dll_data[CS_H0_LEN_LSB+:CS_LEN_W];
  wire [CS_RB_FREE_W-1:0] egr_tlp_dw = 14'd3 + {13'd0, egr_fmt[0]} + {13'd0, egr_dll_data[CS_H0_TD_BIT]}
      + (egr_fmt[1] ? ((egr_len == 10'd0) ? 14'd1024 : {4'd0, egr_len}) : 14'd0);
  wire x0_numbered = x0_valid_q && x0_new_q && x0_eop_q && !x0_nullify_q;
  wire x0_leaving_eop = x0_numbered && tx_advance;

  // The TLP in the input stage is numbered in the cycle that a new one is
  // taken, so the new one is checked against the window with the sequence
  // number after it. Held TLPs are not counted in rp_acked_seq, so a port
  // that holds some takes a new TLP only in a cycle in which none is numbered.
  wire [CS_SEQ_W-1:0] egr_ahead = rp_next_seq + 12'd1 - rp_acked_seq;
  wire egr_window = rp_window_ok && !(x0_numbered && (rp_held || egr_ahead[CS_SEQ_W-1]));
  wire egr_room = (egr_tlp_dw + W[CS_RB_FREE_W-1:0]) <= rp_free && egr_window;
  wire use_replay = !tx_egr_open_q && rp_replay_busy;

  // an open tlp is drained and dropped when the link goes down, so the egress
  // is never left inside a tlp
  assign dll_egr_ready = (tx_sink_q && tx_egr_open_q)
      || (tx_advance && tx_active && !tx_flush && (tx_egr_open_q || (!rp_replay_busy && egr_room)));
  assign rp_out_take = tx_advance && tx_active && !tx_flush && use_replay && rp_out_valid;
  assign rp_egr_open = tx_egr_open_q || (x0_valid_q && x0_new_q);
  wire egr_take = egr_dll_valid && dll_egr_ready && (tx_egr_open_q || egr_dll_sop);

  assign rp_wr_valid   = x0_valid_q && x0_new_q && tx_advance;
  assign rp_wr_eop     = x0_eop_q;
  assign rp_wr_cnt     = x0_cnt_q;
  assign rp_wr_data    = x0_data_q;
  assign rp_wr_nullify = x0_nullify_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x0_valid_q    <= 1'b0;
      x0_new_q      <= 1'b0;
      tx_egr_open_q <= 1'b0;
      tx_sink_q     <= 1'b0;
      x0_seq_q      <= 12'd0;
    end else if (tx_flush || tx_sink_q) begin
      x0_valid_q <= 1'b0;
      x0_new_q   <= 1'b0;
      tx_sink_q  <= tx_egr_open_q && !(tx_sink_q && egr_dll_valid && egr_dll_eop);
      if (tx_sink_q && egr_dll_valid && egr_dll_eop) tx_egr_open_q <= 1'b0;
    end else if (tx_advance) begin
      x0_valid_q <= egr_take || rp_out_take;
      x0_new_q   <= egr_take;
      if (egr_take) tx_egr_open_q <= !egr_dll_eop;
      if (egr_take && egr_dll_sop) x0_seq_q <= rp_next_seq + {11'd0, x0_leaving_eop};
      else if (rp_out_take) x0_seq_q <= rp_out_seq;
    end
  end

  always @(posedge clk) begin
    if (tx_advance) begin
      x0_sop_q     <= use_replay ? rp_out_sop : egr_dll_sop;
      x0_eop_q     <= use_replay ? rp_out_eop : egr_dll_eop;
      x0_cnt_q     <= use_replay ? rp_out_cnt : egr_dll_cnt;
      x0_data_q    <= use_replay ? rp_out_data : egr_dll_data;
      x0_nullify_q <= use_replay ? rp_out_nullify : egr_dll_nullify;
    end
  end

  // lcrc
  wire                      px_valid;
  wire                      px_sop;
  wire                      px_eop;
  wire [            CW-1:0] px_cnt;
  wire [  W*CS_DW_BITS-1:0] px_data;
  wire [CS_SEQ_FIELD_W-1:0] px_seq;
  wire                      px_nullify;
  wire [     CS_LCRC_W-1:0] px_lcrc;
  wire                      pk_take;

  assign tx_advance = !px_valid || pk_take;

  cs_dll_lcrc #(
      .W     (W),
      .CW    (CW),
      .SIDE_W(1)
  ) u_lcrc (
      .clk          (clk),
      .rst_n        (rst_n),
      .crc_flush    (tx_flush),
      .crc_advance  (tx_advance || tx_flush),
      .crc_in_valid (x0_valid_q),
      .crc_in_sop   (x0_sop_q),
      .crc_in_eop   (x0_eop_q),
      .crc_in_cnt   (x0_cnt_q),
      .crc_in_data  (x0_data_q),
      .crc_in_seq   ({4'b0000, x0_seq_q}),
      .crc_in_side  (x0_nullify_q),
      .crc_out_valid(px_valid),
      .crc_out_sop  (px_sop),
      .crc_out_eop  (px_eop),
      .crc_out_cnt  (px_cnt),
      .crc_out_data (px_data),
      .crc_out_seq  (px_seq),
      .crc_out_side (px_nullify),
      .crc_out_lcrc (px_lcrc)
  );

  // packer: the pending dwords, the new chunk behind them, one beat out
  reg [PB*CS_DW_BITS-1:0] pb_data_q;
  reg [PB-1:0] pb_valid_q;
  reg [PB-1:0] pb_eop_q;
  reg [PB-1:0] pb_edb_q;
  reg pb_sop0_q;
  reg [POS_W-1:0] pb_fill_q;
  reg [1:0] pk_wait_q;

  wire out_free = !tx_valid || tx_ready;
  reg [(W+2)*CS_DW_BITS-1:0] ck_data;
  reg [POS_W-1:0] ck_len;
  reg [POS_W-1:0] ck_pos;
  reg [POS_W-1:0] ck_end;
  reg [POS_W-1:0] pb_round;
  reg ck_hold;
  reg ck_accept;
  reg [M*CS_DW_BITS-1:0] mg_data;
  reg [M-1:0] mg_valid;
  reg [M-1:0] mg_eop;
  reg [M-1:0] mg_edb;
  reg [S-1:0] mg_sop;
  reg [POS_W-1:0] mg_end;
  reg [POS_W-1:0] low_end;
  reg [POS_W-1:0] dl_pos;
  reg dl_place;
  reg [S-1:0] dl_seg;
  reg [CS_LCRC_W-1:0] ck_lcrc;
  wire [CS_DLLP_BODY_W-1:0] dllp_crc = dllp_crc_apply(DLLP_CRC_ROWS, DLLP_CRC_ZERO, tx_dllp_body);
  reg pk_emit;

  // chunk: sequence dword, tlp dwords and the lcrc, packed from dword 0
  wire [POS_W-1:0] ck_body_len = {{(POS_W - CW) {1'b0}}, px_cnt} + {{(POS_W - 1) {1'b0}}, px_sop};
  wire [(W+2)*CS_DW_BITS-1:0] ck_body = px_sop ? {{CS_DW_BITS{1'b0}}, px_data, px_seq, {(CS_DW_BITS - CS_SEQ_FIELD_W) {1'b0}}}
      : {{(2 * CS_DW_BITS) {1'b0}}, px_data};
  wire [(W+2)*CS_DW_BITS-1:0] ck_body_keep = ~({((W + 2) * CS_DW_BITS) {1'b1}} << {ck_body_len, 5'd0});
  wire [(W+2)*CS_DW_BITS-1:0] ck_tail = {{((W + 2) * CS_DW_BITS - CS_LCRC_W) {1'b0}}, ck_lcrc} << {ck_body_len, 5'd0};
  wire [PB-1:0] pb_keep = ~({PB{1'b1}} << pb_fill_q);
  wire [PB*CS_DW_BITS-1:0] pb_keep_data = ~({(PB * CS_DW_BITS) {1'b1}} << {pb_fill_q, 5'd0});
  wire [M-1:0] ck_last = {{(M - 1) {1'b0}}, 1'b1} << (ck_pos + ck_len - 1'b1);

  always @(*) begin
    ck_lcrc = px_nullify ? ~px_lcrc : px_lcrc;
    ck_data = (ck_body & ck_body_keep) | (px_eop ? ck_tail : {((W + 2) * CS_DW_BITS) {1'b0}});
    ck_len = {{(POS_W - CW) {1'b0}}, px_cnt} + {{(POS_W - 1) {1'b0}}, px_sop} + {{(POS_W - 1) {1'b0}}, px_eop};

    // placement, a start at a segment boundary and never two in one beat
    pb_round = (pb_fill_q + ROUND_UP) & SEG_MASK;
    ck_pos = pb_fill_q;
    ck_hold = 1'b0;
    if (px_sop) begin
      ck_pos = pb_round;
      if (tx_dllp_req && pk_wait_q == 2'd3) ck_pos = pb_round + SEG_POS;
      if (ck_pos > BEAT_POS || (pb_sop0_q && ck_pos < BEAT_POS)) ck_pos = BEAT_POS;
    end

    // A start that a waiting DLLP would push into the next beat, with no
    // segment left for the DLLP in this one, is held for a cycle, so the
    // DLLP leads the next beat instead of waiting behind the whole TLP.
    if (px_sop && tx_dllp_req && pk_wait_q == 2'd3 && pb_round + SEG_POS > BEAT_POS) ck_hold = 1'b1;
    ck_accept = px_valid && out_free && pb_fill_q < BEAT_POS && !tx_flush && !ck_hold;
    ck_end    = ck_accept ? ck_pos + ck_len : pb_fill_q;

    // pending dwords, then the chunk behind them
    mg_data  = {{((M - PB) * CS_DW_BITS) {1'b0}}, pb_data_q & pb_keep_data};
    mg_valid = {{(M - PB) {1'b0}}, pb_valid_q & pb_keep};
    mg_eop   = {{(M - PB) {1'b0}}, pb_eop_q & pb_keep};
    mg_edb   = {{(M - PB) {1'b0}}, pb_edb_q & pb_keep};
    mg_sop   = {S{1'b0}};
    if (ck_accept) begin
      mg_data  = mg_data | ({{((M - W - 2) * CS_DW_BITS) {1'b0}}, ck_data} << {ck_pos, 5'd0});
      mg_valid = mg_valid | (~({M{1'b1}} << ck_len) << ck_pos);
      if (px_eop) mg_eop = mg_eop | ck_last;
      if (px_eop && px_nullify) mg_edb = mg_edb | ck_last;
    end
    if (pb_sop0_q) mg_sop[0] = 1'b1;
    for (seg = 0; seg < S; seg = seg + 1) begin
      if (ck_accept && px_sop && ck_pos == SEG_POS * seg[POS_W-1:0]) mg_sop[seg] = 1'b1;
    end
    mg_end  = ck_end;

    // a dllp takes the first whole free segment of the beat
    low_end = (ck_end + ROUND_UP) & SEG_MASK;
    dl_pos  = pb_round;
    if (ck_accept && ck_pos < BEAT_POS && ck_pos < pb_round + SEG_POS) dl_pos = low_end;
    dl_place = tx_dllp_req && out_free && !tx_flush && dl_pos + SEG_POS <= BEAT_POS;
    dl_seg   = {S{1'b0}};
    for (seg = 0; seg < S; seg = seg + 1) begin
      if (dl_place && dl_pos == SEG_POS * seg[POS_W-1:0]) dl_seg[seg] = 1'b1;
    end
    pk_emit = out_free && (mg_end != 0 || dl_place);
  end

  assign pk_take      = ck_accept;
  assign tx_dllp_sent = dl_place;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_fill_q   <= {POS_W{1'b0}};
      pb_sop0_q   <= 1'b0;
      pb_valid_q  <= {PB{1'b0}};
      pk_wait_q   <= 2'd0;
      tx_valid    <= 1'b0;
      tx_dw_valid <= {W{1'b0}};
      tx_sop      <= {S{1'b0}};
      tx_dllp     <= {S{1'b0}};
      tx_eop      <= {W{1'b0}};
      tx_edb      <= {W{1'b0}};
    end else if (tx_flush) begin
      pb_fill_q  <= {POS_W{1'b0}};
      pb_sop0_q  <= 1'b0;
      pb_valid_q <= {PB{1'b0}};
      pk_wait_q  <= 2'd0;
      tx_valid   <= 1'b0;
    end else begin
      if (!tx_dllp_req || dl_place) pk_wait_q <= 2'd0;
      else if (pk_wait_q != 2'd3) pk_wait_q <= pk_wait_q + 2'd1;
      if (out_free) begin
        tx_valid    <= pk_emit;
        pb_fill_q   <= (mg_end > BEAT_POS) ? mg_end - BEAT_POS : {POS_W{1'b0}};
        pb_valid_q  <= mg_valid[W+:PB];
        pb_sop0_q   <= ck_accept && px_sop && ck_pos == BEAT_POS;
        tx_dw_valid <= mg_valid[W-1:0];
        tx_sop      <= mg_sop;
        tx_dllp     <= dl_seg;
        tx_eop      <= mg_eop[W-1:0];
        tx_edb      <= mg_edb[W-1:0];
        for (seg = 0; seg < S; seg = seg + 1) begin
          if (dl_seg[seg]) tx_dw_valid[4*seg+:2] <= 2'b11;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      pb_data_q <= mg_data[CS_DW_BITS*W+:CS_DW_BITS*PB];
      pb_eop_q  <= mg_eop[W+:PB];
      pb_edb_q  <= mg_edb[W+:PB];
      tx_data   <= mg_data[W*CS_DW_BITS-1:0];
      for (seg = 0; seg < S; seg = seg + 1) begin
        if (dl_seg[seg]) tx_data[CS_RXS_DATA_W*seg+:CS_DLLP_W] <= {dllp_crc, tx_dllp_body};
      end
    end
  end

endmodule
