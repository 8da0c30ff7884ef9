module cs_dll_rply #(
    parameter integer W = 16,
    parameter integer CW = 5,
    parameter integer RB_DW = 4096,
    parameter integer REPLAY_LIMIT = 5000,
    parameter integer RETRAIN_WAIT = 32,
    parameter integer RETRAIN_LIMIT = 4096,
    parameter integer RESERVE_DW = 0
) (
    clk,
    rst_n,
    rp_clear,
    rp_keep,
    rp_link_active,
    rp_link_retrain,
    rp_wr_valid,
    rp_wr_eop,
    rp_wr_cnt,
    rp_wr_data,
    rp_wr_nullify,
    rp_next_seq,
    rp_acked_seq,
    rp_free,
    rp_window_ok,
    rp_commit,
    rp_empty,
    rp_held,
    rp_an_valid,
    rp_an_nak,
    rp_an_seq,
    rp_egr_open,
    rp_replay_busy,
    rp_out_valid,
    rp_out_sop,
    rp_out_eop,
    rp_out_cnt,
    rp_out_data,
    rp_out_seq,
    rp_out_nullify,
    rp_out_take,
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
    fo_dll_free,
    rp_split,
    rp_evt_timeout,
    rp_evt_rollover,
    rp_evt_replay,
    rp_evt_dlp,
    rp_evt_sbe,
    rp_evt_dbe,
    rp_retrain,
    rp_link_fail
);

  /* verilator lint_off UNUSEDPARAM */  // shared field lists
  `include "cs_params.vh"
  `include "cs_tlp.vh"
  `include "cs_dll.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire rp_clear;
  input wire rp_keep;
  input wire rp_link_active;
  input wire rp_link_retrain;

  // new tlps, from the transmit input stage
  input wire rp_wr_valid;
  input wire rp_wr_eop;
  input wire [CW-1:0] rp_wr_cnt;
  input wire [W*CS_DW_BITS-1:0] rp_wr_data;
  input wire rp_wr_nullify;
  output wire [CS_SEQ_W-1:0] rp_next_seq;
  output wire [CS_SEQ_W-1:0] rp_acked_seq;
  output wire [CS_RB_FREE_W-1:0] rp_free;
  output wire rp_window_ok;
  output reg rp_commit;
  output wire rp_empty;
  output wire rp_held;

  // received ack and nak
  input wire rp_an_valid;
  input wire rp_an_nak;
  input wire [CS_SEQ_W-1:0] rp_an_seq;

  // replay stream to the transmit input stage
  input wire rp_egr_open;
  output wire rp_replay_busy;
  output wire rp_out_valid;
  output wire rp_out_sop;
  output wire rp_out_eop;
  output wire [CW-1:0] rp_out_cnt;
  output wire [W*CS_DW_BITS-1:0] rp_out_data;
  output wire [CS_SEQ_W-1:0] rp_out_seq;
  output wire rp_out_nullify;
  input wire rp_out_take;

  // failover read port
  input wire fo_dll_rd_start;
  output wire dll_fo_rd_valid;
  output wire dll_fo_rd_sop;
  output wire dll_fo_rd_eop;
  output wire [W*CS_DW_BITS-1:0] dll_fo_rd_data;
  output wire [CW-1:0] dll_fo_rd_cnt;
  output wire dll_fo_rd_bad;
  output wire dll_fo_rd_lost;
  input wire fo_dll_rd_ready;
  output reg dll_fo_rd_done;
  input wire fo_dll_free;
  output wire rp_split;

  // events
  output reg rp_evt_timeout;
  output reg rp_evt_rollover;
  output reg rp_evt_replay;
  output reg rp_evt_dlp;
  output reg rp_evt_sbe;
  output reg rp_evt_dbe;
  output reg rp_retrain;
  output reg rp_link_fail;

  localparam integer AW = $clog2(RB_DW);
  localparam integer PTR_W = AW + 1;
  localparam integer BANK_AW = $clog2(W);
  localparam integer ROW_AW = AW - 1 - BANK_AW;
  localparam integer TBL_DEPTH = 2048;
  localparam integer TBL_AW = 11;
  localparam integer TIMER_W = $clog2(REPLAY_LIMIT + 1);
  localparam integer PFQ = 4;
  localparam integer NSLOT = W / 2 + 1;
  localparam integer SLOT_DW = W + 2;
  localparam [2:0] PFQ_DEPTH = PFQ[2:0];
  localparam integer RT_W = $clog2(RETRAIN_LIMIT + 1);
  localparam integer ECC_W = CS_RB_WORD_W - CS_RB_DATA_W;

  integer                  bank;
  integer                  slot;

  reg     [     PTR_W-1:0] rp_wr_ptr_q;
  reg     [     PTR_W-1:0] rp_ack_ptr_q;
  reg     [     PTR_W-1:0] rp_tlp_start_q;
  reg     [CS_DW_BITS-1:0] rp_tail_q;
  reg     [CS_DW_BITS-1:0] rp_tail_start_q;
  reg     [  CS_SEQ_W-1:0] rp_nts_q;
  reg     [  CS_SEQ_W-1:0] rp_ackd_q;
  reg     [           1:0] rp_replay_num_q;
  reg     [   TIMER_W-1:0] rp_timer_q;

  reg                      rp_tbl_fail_q;

  // TLPs kept from an earlier link, oldest first, ahead of the link's own
  reg     [    TBL_AW-1:0] rp_base_q;
  reg                      rp_frz_q;
  reg     [  CS_SEQ_W-1:0] rp_hold_seq_q;
  reg     [  CS_SEQ_W-1:0] rp_hold_last_q;
  reg     [     PTR_W-1:0] rp_hold_ptr_q;
  reg                      rp_hold_stale_q;
  reg                      rp_hold_rd_q;

  // A port that dies again while it still holds TLPs of an earlier link
  // keeps its new link's unacknowledged TLPs apart, ahead of the held range,
  // because they are copies of TLPs older than the held range.
  reg                      rp_split_q;
  reg                      rp_split_rd_q;
  reg     [  CS_SEQ_W-1:0] rp_split_seq_q;
  reg     [  CS_SEQ_W-1:0] rp_split_last_q;
  reg     [     PTR_W-1:0] rp_split_ptr_q;
  reg                      rp_split_stale_q;
  reg                      rp_split_tbl_q;

  // own read of the split range on a live link, and where it started
  reg                      rp_split_own_q;
  reg     [  CS_SEQ_W-1:0] rp_split_from_q;
  reg     [  CS_SEQ_W-1:0] rp_split_nts_q;
  reg                      rp_split_mute_q;

  // held TLPs read by the port's own failover read, so the copies may use
  // the reserve
  reg                      rp_own_rd_q;
  wire    [  CS_SEQ_W-1:0] rp_hold_seq = rp_frz_q ? rp_hold_seq_q : rp_ackd_q + 12'd1;
  wire    [     PTR_W-1:0] rp_hold_ptr = rp_frz_q ? rp_hold_ptr_q : rp_ack_ptr_q;

  wire    [     PTR_W-1:0] rp_used = rp_wr_ptr_q - rp_hold_ptr;
  wire    [  CS_SEQ_W-1:0] rp_outstanding = rp_nts_q - rp_ackd_q - 12'd1;
  wire    [  CS_SEQ_W-1:0] rp_kept = rp_nts_q - rp_hold_seq;

  // The copies on the new link follow the split range one for one, so a
  // death during the own read keeps the range from the first copy not
  // acknowledged.
  wire    [  CS_SEQ_W-1:0] rp_split_acked = rp_ackd_q + 12'd1 - rp_split_nts_q;
  wire    [  CS_SEQ_W-1:0] rp_split_left = rp_split_last_q + 12'd1 - rp_split_from_q;
  wire                     rp_split_gone = rp_split_acked >= rp_split_left;

  assign rp_next_seq  = rp_nts_q;
  assign rp_acked_seq = rp_ackd_q;
  // The reserve keeps room for one largest TLP beyond what a dead link can
  // leave held, so the copies of a port's own held TLPs always fit.
  localparam integer RB_ROOM = RB_DW - RESERVE_DW;
  wire rp_reserve_open = rp_frz_q && rp_own_rd_q;
  // copies taken into the reserve can outlast its closing, so the room stops at zero
  wire [CS_RB_FREE_W:0] rp_room = (rp_reserve_open ? RB_DW[CS_RB_FREE_W:0] : RB_ROOM[CS_RB_FREE_W:0]) -
      {{(CS_RB_FREE_W + 1 - PTR_W) {1'b0}}, rp_used};
  assign rp_free      = rp_room[CS_RB_FREE_W] ? {CS_RB_FREE_W{1'b0}} : rp_room[CS_RB_FREE_W-1:0];
  assign rp_window_ok = rp_kept < 12'd2047 && !rp_tbl_fail_q;
  assign rp_empty     = rp_outstanding == 12'd0;
  assign rp_held      = rp_frz_q;
  assign rp_split     = rp_split_q;

  // start table
  reg                          rp_tbl_we;
  reg     [        TBL_AW-1:0] rp_tbl_waddr;
  reg     [      CS_RST_W-1:0] rp_tbl_wdata;
  reg                          rp_tbl_re;
  reg     [        TBL_AW-1:0] rp_tbl_raddr;
  wire    [CS_RST_STORE_W-1:0] rp_tbl_rword;
  reg     [      CS_RST_W-1:0] rp_tbl_rdata;
  reg     [  CS_RST_ECC_W-1:0] rp_tbl_syndrome;
  reg                          rp_tbl_sbe;
  reg                          rp_tbl_dbe;
  integer                      tbl_bit;

  cs_ram_1r1w #(
      .DEPTH (TBL_DEPTH),
      .WIDTH (CS_RST_STORE_W),
      .ADDR_W(TBL_AW)
  ) u_table (
      .clk        (clk),
      .ram_wr_en  (rp_tbl_we),
      .ram_wr_addr(rp_tbl_waddr),
      .ram_wr_data({rst_ecc_check(rp_tbl_wdata), rp_tbl_wdata}),
      .ram_rd_en  (rp_tbl_re),
      .ram_rd_addr(rp_tbl_raddr),
      .ram_rd_data(rp_tbl_rword)
  );

  // table secded, a single flipped bit is corrected
  always @(*) begin
    rp_tbl_syndrome = rp_tbl_rword[CS_RST_W+:CS_RST_ECC_W] ^
        rst_ecc_check(rp_tbl_rword[CS_RST_W-1:0]);
    rp_tbl_rdata = rp_tbl_rword[CS_RST_W-1:0];
    for (tbl_bit = 0; tbl_bit < CS_RST_W; tbl_bit = tbl_bit + 1) begin
      if (rp_tbl_syndrome == CS_RST_ECC_COLUMNS[CS_RST_ECC_PITCH*tbl_bit+:CS_RST_ECC_W])
        rp_tbl_rdata[tbl_bit] = !rp_tbl_rword[tbl_bit];
    end
    rp_tbl_sbe = ^rp_tbl_syndrome;
    rp_tbl_dbe = rp_tbl_syndrome != {CS_RST_ECC_W{1'b0}} && !(^rp_tbl_syndrome);
  end

  // write of new tlps, whole 64-bit words, the odd dword ahead taken from the
  // tail; slot k holds the k-th word of the beat and goes to bank word0 + k
  wire [PTR_W-1:0] rp_wr_end = rp_wr_ptr_q + {{(PTR_W - CW) {1'b0}}, rp_wr_cnt};
  wire [CW-1:0] rp_wr_last = rp_wr_cnt - 1'b1;
  wire [CW-1:0] rp_wr_span = {{(CW - 1) {1'b0}}, rp_wr_ptr_q[0]} + rp_wr_cnt - 1'b1;
  wire [AW-2:0] rp_wr_word0 = rp_wr_ptr_q[AW-1:1];
  wire [BANK_AW-1:0] rp_wr_bank0 = rp_wr_word0[BANK_AW-1:0];
  wire [SLOT_DW*CS_DW_BITS-1:0] rp_wr_aligned = rp_wr_ptr_q[0] ? {{CS_DW_BITS{1'b0}}, rp_wr_data, rp_tail_q}
      : {{(2 * CS_DW_BITS) {1'b0}}, rp_wr_data};
  wire [SLOT_DW*CS_DW_BITS-1:0] rp_wr_keep = ~({(SLOT_DW * CS_DW_BITS) {1'b1}} << {rp_wr_span + 1'b1, 5'd0});
  wire [NSLOT*CS_RB_DATA_W-1:0] rp_slot_wvec = rp_wr_aligned[NSLOT*CS_RB_DATA_W-1:0]
      & rp_wr_keep[NSLOT*CS_RB_DATA_W-1:0];
  reg [CS_RB_DATA_W-1:0] rp_slot_wdata[0:NSLOT-1];
  wire [NSLOT*ECC_W-1:0] rp_slot_check;
  reg [CS_RB_WORD_W-1:0] rp_slot_words[0:NSLOT-1];
  wire [2*W-1:0] rp_wr_used;
  wire [W-1:0] rp_wr_wrap = ~({W{1'b1}} << rp_wr_bank0);
  wire [ROW_AW-1:0] rp_wr_row = rp_wr_word0[AW-2:BANK_AW];
  reg [W-1:0] rp_bank_we;
  reg [ROW_AW-1:0] rp_bank_waddr[0:W-1];
  reg [CS_RB_WORD_W-1:0] rp_bank_wdata[0:W-1];
  reg [BANK_AW-1:0] rp_bank_slot;

  always @(*) begin
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin
      rp_slot_wdata[slot] = rp_slot_wvec[CS_RB_DATA_W*slot+:CS_RB_DATA_W];
      rp_slot_words[slot] = {
        rp_slot_check[ECC_W*slot+:ECC_W], rp_slot_wvec[CS_RB_DATA_W*slot+:CS_RB_DATA_W]
      };
    end
  end

  assign rp_wr_used = {2{~({W{1'b1}} << (rp_wr_span[CW-1:1] + 1'b1))}} << rp_wr_bank0;

  always @(*) begin
    for (bank = 0; bank < W; bank = bank + 1) begin
      rp_bank_slot        = bank[BANK_AW-1:0] - rp_wr_bank0;
      rp_bank_we[bank]    = rp_wr_valid && rp_wr_used[W+bank];
      rp_bank_waddr[bank] = rp_wr_row + {{(ROW_AW - 1) {1'b0}}, rp_wr_wrap[bank]};
      rp_bank_wdata[bank] = {CS_RB_WORD_W{1'b0}};
      if ({1'b0, rp_bank_slot} < NSLOT[BANK_AW:0])
        rp_bank_wdata[bank] = rp_slot_words[rp_bank_slot];
    end
  end

  // read side signals, driven below
  reg [W-1:0] rp_bank_re;
  reg [ROW_AW-1:0] rp_bank_raddr[0:W-1];
  wire [CS_RB_WORD_W-1:0] rp_bank_rdata[0:W-1];
  reg [CS_RB_WORD_W-1:0] rp_slot_rdata[0:NSLOT-1];
  // a beat spans at most W + 1 dwords, so the top dword of the last slot is
  // never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NSLOT*CS_RB_DATA_W-1:0] rp_rd_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NSLOT-1:0] rp_rd_sbe;
  wire [NSLOT-1:0] rp_rd_dbe;

  genvar bank_index;
  genvar slot_index;
  generate
    for (bank_index = 0; bank_index < W; bank_index = bank_index + 1) begin : g_bank
      cs_ram_1r1w #(
          .DEPTH (1 << ROW_AW),
          .WIDTH (72),
          .ADDR_W(ROW_AW)
      ) u_ram (
          .clk        (clk),
          .ram_wr_en  (rp_bank_we[bank_index]),
          .ram_wr_addr(rp_bank_waddr[bank_index]),
          .ram_wr_data(rp_bank_wdata[bank_index]),
          .ram_rd_en  (rp_bank_re[bank_index]),
          .ram_rd_addr(rp_bank_raddr[bank_index]),
          .ram_rd_data(rp_bank_rdata[bank_index])
      );
    end
    for (slot_index = 0; slot_index < NSLOT; slot_index = slot_index + 1) begin : g_slot
      cs_secded64_enc u_enc (
          .ecc_data (rp_slot_wdata[slot_index]),
          .ecc_check(rp_slot_check[ECC_W*slot_index+:ECC_W])
      );
      cs_secded64_dec u_dec (
          .ecc_data     (rp_slot_rdata[slot_index][CS_RB_DATA_W-1:0]),
          .ecc_check    (rp_slot_rdata[slot_index][CS_RB_WORD_W-1:CS_RB_DATA_W]),
          .ecc_corrected(rp_rd_vec[CS_RB_DATA_W*slot_index+:CS_RB_DATA_W]),
          .ecc_sbe      (rp_rd_sbe[slot_index]),
          .ecc_dbe      (rp_rd_dbe[slot_index])
      );
    end
  endgenerate

  // reader state
  reg rd_active_q;
  reg rd_first_q;
  reg rd_to_fo_q;
  reg [CS_SEQ_W-1:0] rd_fetch_seq_q;
  reg [CS_SEQ_W-1:0] rd_last_seq_q;
  reg rd_fetch_done_q;
  reg rd_fetch_inflight_q;
  reg [CS_SEQ_W-1:0] rd_fetch_inflight_seq_q;
  reg [CS_SEQ_W-1:0] rd_force_seq_q;
  reg rd_force_q;
  reg [CS_SEQ_W-1:0] pfq_seq_q[0:PFQ-1];
  reg [PTR_W-1:0] pfq_end_q[0:PFQ-1];
  reg pfq_poison_q[0:PFQ-1];
  reg [2:0] pfq_count_q;
  reg cur_valid_q;
  reg [CS_SEQ_W-1:0] cur_seq_q;
  reg [PTR_W-1:0] cur_start_q;
  reg [PTR_W-1:0] cur_ptr_q;
  reg [PTR_W-1:0] cur_end_q;
  reg cur_poison_q;
  reg [PTR_W-1:0] cur_next_start_q;
  reg rd_fo_req_q;
  reg rd_fo_resume_q;
  reg rd_fo_split_q;
  reg rd_fo_link_q;
  reg [CS_SEQ_W-1:0] rd_fo_next_seq_q;
  reg [PTR_W-1:0] rd_fo_next_ptr_q;
  wire rd_rp_active = rd_active_q && !rd_to_fo_q;
  wire rd_fo_active = rd_active_q && rd_to_fo_q;

  // ram stage
  reg rs_valid_q;
  reg rs_sop_q;
  reg rs_eop_q;
  reg [CW-1:0] rs_cnt_q;
  reg [CS_SEQ_W-1:0] rs_seq_q;
  reg rs_poison_q;
  reg [BANK_AW:0] rs_rot_q;
  reg [NSLOT-1:0] rs_words_q;
  reg [PTR_W-1:0] rs_start_q;
  reg [PTR_W-1:0] rs_end_q;
  reg rs_tlp_dbe_q;
  reg rs_hdr_bad_q;

  // output of the ram stage
  reg [BANK_AW-1:0] rs_bank;
  wire [W*CS_DW_BITS-1:0] rs_shifted = rs_rot_q[0] ? rp_rd_vec[CS_DW_BITS+:W*CS_DW_BITS] : rp_rd_vec[W*CS_DW_BITS-1:0];
  reg [W*CS_DW_BITS-1:0] rs_data;
  wire rs_dbe = |(rp_rd_dbe & rs_words_q);
  wire rs_sbe = |(rp_rd_sbe & rs_words_q);
  wire rs_take = rs_valid_q && (rd_to_fo_q ? fo_dll_rd_ready : rp_out_take);

  // A double-bit error in a word holding header dwords cannot be poisoned
  // around. The link's replay stops with the tlp nullified and the link is
  // taken down, and a failover read drops the tlp.
  wire [2:0] rs_hdr_words = (rs_rot_q[0] ? 3'b111 : 3'b011) & rs_words_q[2:0];
  wire rs_hdr_bad = rs_hdr_bad_q || (rs_sop_q && |(rp_rd_dbe[2:0] & rs_hdr_words));
  wire rs_nullify = rs_eop_q && ((!rs_poison_q && (rs_dbe || rs_tlp_dbe_q)) || rs_hdr_bad);

  always @(*) begin
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin
      rs_bank = rs_rot_q[BANK_AW:1] + slot[BANK_AW-1:0];
      rp_slot_rdata[slot] = rp_bank_rdata[rs_bank];
    end
    rs_data = rs_shifted;
    if (rs_sop_q && rs_poison_q) rs_data[CS_H0_EP_BIT] = 1'b1;
  end

  assign rp_out_valid    = rs_valid_q && !rd_to_fo_q;
  assign rp_out_sop      = rs_sop_q;
  assign rp_out_eop      = rs_eop_q;
  assign rp_out_cnt      = rs_cnt_q;
  assign rp_out_data     = rs_data;
  assign rp_out_seq      = rs_seq_q;
  assign rp_out_nullify  = rs_nullify;
  assign dll_fo_rd_valid = rs_valid_q && rd_to_fo_q;
  assign dll_fo_rd_sop   = rs_sop_q;
  assign dll_fo_rd_eop   = rs_eop_q;
  assign dll_fo_rd_data  = rs_data;
  assign dll_fo_rd_cnt   = rs_cnt_q;
  assign dll_fo_rd_bad   = rs_nullify;
  assign dll_fo_rd_lost  = rs_hdr_bad;

  // replay requests
  reg rp_req_q;
  reg rt_wait_q;
  reg rt_retrained_q;
  reg rt_seen_q;
  reg [RT_W-1:0] rt_count_q;
  wire rt_done = rt_wait_q && (rt_count_q == RETRAIN_LIMIT[RT_W-1:0]
      || (!rp_link_retrain && (rt_seen_q || rt_count_q >= RETRAIN_WAIT[RT_W-1:0])));
  reg rp_purge_pend_q;
  reg [TBL_AW-1:0] rp_purge_seq_q;
  reg rp_purge_rd_q;
  wire [CS_SEQ_W-1:0] an_newest = rp_nts_q - 12'd1 - rp_an_seq;
  wire [CS_SEQ_W-1:0] an_acked = rp_nts_q - 12'd1 - rp_ackd_q;
  wire an_in_range = an_newest <= an_acked;
  wire an_progress = an_newest < an_acked;
  wire an_ok = rp_an_valid && rp_link_active && an_in_range;
  wire rp_timer_full = rp_timer_q == REPLAY_LIMIT[TIMER_W-1:0];
  wire rp_timeout = rp_link_active && !rp_empty && !rd_rp_active && !rp_req_q && !rp_tbl_fail_q
      && rp_timer_full;

  // a restart waits for the tlp in flight on either side to end
  wire rd_idle = !rd_active_q && !rs_valid_q;
  wire rd_boundary = rd_idle || (rs_take && rs_eop_q);
  wire rd_dbe_restart = rs_take && rs_nullify && !rs_hdr_bad;
  wire rd_hdr_stop = rs_take && rs_nullify && rs_hdr_bad && !rd_to_fo_q;
  wire rd_done = rd_active_q && !cur_valid_q && pfq_count_q == 3'd0 && rd_fetch_done_q && !rd_fetch_inflight_q
      && (!rs_valid_q || (rs_take && rs_eop_q && !rs_nullify));
  wire [CS_SEQ_W-1:0] rd_ahead = rs_seq_q - rp_ackd_q;
  wire rd_behind = rd_ahead == 12'd0 || rd_ahead[11];
  wire rd_replay_go = rp_req_q && rp_link_active && !rp_egr_open && !rp_purge_pend_q && !rp_purge_rd_q
      && rd_boundary && !rd_dbe_restart && !rp_empty && !rt_wait_q && !rp_tbl_fail_q && !rd_fo_active;

  // a rollover stops the reader and retrains; the replay it asked for starts
  // once the link is back and is not counted again
  wire rd_counted = rd_replay_go && !rt_retrained_q;
  wire rd_rollover = rd_counted && rp_replay_num_q == 2'd3;

  // a reader that has not yet passed the oldest entry just goes on, so the
  // sequence numbers on the wire never jump forward
  wire rd_replay_keep = rd_replay_go && !rd_rollover && rd_active_q && rs_take && rs_eop_q && rd_behind
      && !rd_done;
  wire rd_replay_start = rd_replay_go && !rd_rollover && !rd_replay_keep;
  // A down port's link range is moved into the held or split range first.
  // A split port that took another path's copies keeps them in its link
  // range, ahead of its split range.
  wire rp_link_extra = rp_split_q && !rp_split_own_q && !rp_empty;
  wire rp_freeze_due = !rp_link_active && ((!rp_empty && !rp_link_extra) || rp_split_own_q
      || rp_wr_ptr_q != rp_tlp_start_q);
  wire rp_hold_ends;
  wire rp_freeze = rp_freeze_due && !rp_wr_valid && !rp_purge_pend_q && !rp_purge_rd_q && !rp_hold_ends;

  // A live split port starts its own read only with every TLP of its link
  // acknowledged, so that the copies are the only TLPs behind them.
  wire rd_fo_fresh = !rd_fo_resume_q;
  wire rd_fo_start = rd_fo_req_q && rd_idle && !rp_freeze_due && !rp_hold_stale_q && !rp_hold_rd_q
      && !rp_split_stale_q && !rp_split_tbl_q && !rp_purge_pend_q && !rp_purge_rd_q
      && !(rp_link_active && (rp_req_q || rt_wait_q || (rp_split_q && rd_fo_fresh && !rp_empty)));
  wire rd_fo_on_link = rp_link_extra && !rp_link_active;
  wire rd_fo_on_split = rp_split_q && !rd_fo_on_link;
  wire rd_restart = rd_replay_start || rd_fo_start || rd_dbe_restart;

  // A replay asked for while a live port reads its held range takes the
  // reader at the next TLP boundary of the read, which resumes from the
  // oldest held TLP once the replay has ended.
  wire rd_fo_boundary = (rs_take && rs_eop_q) || (!rs_valid_q && (!cur_valid_q || cur_ptr_q == cur_start_q));
  wire rd_fo_yield = rd_fo_active && rp_link_active && rp_req_q && rd_fo_boundary && !rd_done
      && !rd_dbe_restart;
  wire rd_cancel = !rp_link_active && !rd_to_fo_q;

  assign rp_replay_busy = (rp_req_q && !rd_fo_active) || rt_wait_q || rd_rp_active || (rs_valid_q && !rd_to_fo_q);

  // Held entries are freed in their order, each when its copy commits or
  // when the failover engine drops it. A split port frees the TLPs of its
  // last link first, once their read has started, because they are the
  // older copies. Its read stops after them, so that the failover engine can
  // send the other path's held TLPs before the held range. Frees that
  // follow a death during the own read of the split range belong to copies
  // that were dropped, so they are ignored until the next read.
  wire rp_free_mute = rp_split_mute_q || (rp_split_own_q && !rp_link_active);
  wire rp_free_take = fo_dll_free && !rp_free_mute;
  wire rp_free_link = rp_free_take && rp_split_rd_q && rp_link_extra && !rp_link_active;
  wire rp_free_split = rp_free_take && rp_split_rd_q && rp_split_q && !rp_free_link;
  wire rp_free_hit = rp_frz_q && rp_free_take && !rp_free_link && !rp_free_split;

  wire rd_fo_tlp_end = rs_take && rs_eop_q && rd_to_fo_q && !rd_dbe_restart;

  // an uncorrectable table entry stops the port's transmitter, because the
  // boundaries behind it are lost; the link going down clears it
  wire rp_tbl_used = rp_purge_rd_q || rd_fetch_inflight_q || rp_hold_rd_q || rp_split_tbl_q;
  wire rp_tbl_bad = rp_tbl_used && rp_tbl_dbe;
  // an uncorrectable entry of a kept range ends its read and drops the rest of that range
  wire rp_fo_bad = rp_tbl_bad && rd_fetch_inflight_q && rd_to_fo_q;
  wire rp_split_bad = (rp_tbl_bad && rp_split_tbl_q) || (rp_fo_bad && rd_fo_split_q);
  wire rp_link_bad = rp_fo_bad && rd_fo_link_q;
  wire rp_hold_bad = (rp_tbl_bad && rp_hold_rd_q) || (rp_fo_bad && !rd_fo_split_q && !rd_fo_link_q);
  wire rp_range_bad = rp_hold_bad || rp_split_bad || rp_link_bad;
  // a freeze waits while the held range ends, because the split range may move into it
  assign rp_hold_ends = (rp_free_hit && rp_hold_seq_q == rp_hold_last_q) || rp_hold_bad;
  wire pfq_push = rd_fetch_inflight_q && !rp_tbl_dbe && !rp_tbl_fail_q;

  // table port: purge reads first, then the prefetch
  wire pfq_room = (pfq_count_q + {2'd0, rd_fetch_inflight_q}) < PFQ_DEPTH;
  wire fetch_go = rd_active_q && !rd_restart && !rd_rollover && !rd_fo_yield && !rd_fetch_done_q
      && !rp_tbl_fail_q && !rp_tbl_bad && pfq_room && !rp_purge_pend_q;
  wire rp_hold_re = rp_hold_stale_q && rp_frz_q && !rp_hold_rd_q && !rp_purge_pend_q && !fetch_go;
  wire rp_split_re = rp_split_stale_q && rp_split_q && !rp_split_tbl_q && !rp_purge_pend_q && !fetch_go
      && !rp_hold_re;
  wire [PTR_W-1:0] cur_left = cur_end_q - cur_ptr_q;
  wire cur_last = cur_left <= W[PTR_W-1:0];
  wire [CW-1:0] cur_cnt = cur_last ? cur_left[CW-1:0] : W[CW-1:0];
  wire issue_go = cur_valid_q && !rd_restart && !rd_rollover && !rd_fo_yield && (!rs_valid_q || rs_take);
  wire pfq_pop = pfq_count_q != 3'd0 && (!cur_valid_q || (issue_go && cur_last));
  wire [1:0] pfq_tail = pfq_count_q[1:0] - 2'd1;


  always @(*) begin
    rp_tbl_re    = 1'b0;
    rp_tbl_raddr = rd_fetch_seq_q[TBL_AW-1:0] + rp_base_q;
    if (rp_purge_pend_q) begin
      rp_tbl_re    = 1'b1;
      rp_tbl_raddr = rp_purge_seq_q;
    end else if (fetch_go) begin
      rp_tbl_re = 1'b1;
    end else if (rp_hold_re) begin
      rp_tbl_re    = 1'b1;
      rp_tbl_raddr = rp_hold_seq_q[TBL_AW-1:0] - 1'b1 + rp_base_q;
    end else if (rp_split_re) begin
      rp_tbl_re    = 1'b1;
      rp_tbl_raddr = rp_split_seq_q[TBL_AW-1:0] - 1'b1 + rp_base_q;
    end
    rp_tbl_we    = rp_wr_valid && rp_wr_eop && !rp_wr_nullify;
    rp_tbl_waddr = rp_nts_q[TBL_AW-1:0] + rp_base_q;
    rp_tbl_wdata = {{(CS_RST_W - PTR_W) {1'b0}}, rp_wr_end};
    if (rd_dbe_restart) begin
      rp_tbl_we    = 1'b1;
      rp_tbl_waddr = rs_seq_q[TBL_AW-1:0] + rp_base_q;
      rp_tbl_wdata = {{(CS_RST_W - PTR_W) {1'b0}}, rs_end_q};
      rp_tbl_wdata[CS_RST_POISON_BIT] = 1'b1;
    end
  end

  // bank reads of the current beat
  wire [AW-2:0] rd_word0 = cur_ptr_q[AW-1:1];
  wire [BANK_AW-1:0] rd_bank0 = rd_word0[BANK_AW-1:0];
  // only the word part of the last dword matters on reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CW-1:0] rd_span = {{(CW - 1) {1'b0}}, cur_ptr_q[0]} + cur_cnt - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_AW-1:0] rd_row = rd_word0[AW-2:BANK_AW];
  wire [W-1:0] rd_words = ~({W{1'b1}} << (rd_span[CW-1:1] + 1'b1));
  wire [2*W-1:0] rd_used = {2{rd_words}} << rd_bank0;
  wire [W-1:0] rd_wrap = ~({W{1'b1}} << rd_bank0);
  always @(*) begin
    for (bank = 0; bank < W; bank = bank + 1) begin
      rp_bank_re[bank]    = issue_go && rd_used[W+bank];
      rp_bank_raddr[bank] = rd_row + {{(ROW_AW - 1) {1'b0}}, rd_wrap[bank]};
    end
  end

  integer entry;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_wr_ptr_q             <= {PTR_W{1'b0}};
      rp_ack_ptr_q            <= {PTR_W{1'b0}};
      rp_tlp_start_q          <= {PTR_W{1'b0}};
      rp_tail_q               <= {CS_DW_BITS{1'b0}};
      rp_tail_start_q         <= {CS_DW_BITS{1'b0}};
      rp_nts_q                <= 12'd0;
      rp_ackd_q               <= 12'hFFF;
      rp_replay_num_q         <= 2'd0;
      rp_timer_q              <= {TIMER_W{1'b0}};
      rp_req_q                <= 1'b0;
      rp_tbl_fail_q           <= 1'b0;
      rp_base_q               <= {TBL_AW{1'b0}};
      rp_frz_q                <= 1'b0;
      rp_hold_seq_q           <= 12'd0;
      rp_hold_last_q          <= 12'd0;
      rp_hold_ptr_q           <= {PTR_W{1'b0}};
      rp_hold_stale_q         <= 1'b0;
      rp_hold_rd_q            <= 1'b0;
      rp_split_q              <= 1'b0;
      rp_split_rd_q           <= 1'b0;
      rp_split_seq_q          <= 12'd0;
      rp_split_last_q         <= 12'd0;
      rp_split_ptr_q          <= {PTR_W{1'b0}};
      rp_split_stale_q        <= 1'b0;
      rp_split_tbl_q          <= 1'b0;
      rp_split_own_q          <= 1'b0;
      rp_split_from_q         <= 12'd0;
      rp_split_nts_q          <= 12'd0;
      rp_split_mute_q         <= 1'b0;
      rp_own_rd_q             <= 1'b0;
      rd_fo_req_q             <= 1'b0;
      rd_fo_resume_q          <= 1'b0;
      rd_fo_split_q           <= 1'b0;
      rd_fo_link_q            <= 1'b0;
      rd_fo_next_seq_q        <= 12'd0;
      rd_fo_next_ptr_q        <= {PTR_W{1'b0}};
      rt_wait_q               <= 1'b0;
      rt_retrained_q          <= 1'b0;
      rt_seen_q               <= 1'b0;
      rt_count_q              <= {RT_W{1'b0}};
      rp_purge_pend_q         <= 1'b0;
      rp_purge_seq_q          <= {TBL_AW{1'b0}};
      rp_purge_rd_q           <= 1'b0;
      rp_commit               <= 1'b0;
      rd_active_q             <= 1'b0;
      rd_first_q              <= 1'b0;
      rd_to_fo_q              <= 1'b0;
      rd_fetch_seq_q          <= 12'd0;
      rd_last_seq_q           <= 12'd0;
      rd_fetch_done_q         <= 1'b0;
      rd_fetch_inflight_q     <= 1'b0;
      rd_fetch_inflight_seq_q <= 12'd0;
      rd_force_seq_q          <= 12'd0;
      rd_force_q              <= 1'b0;
      pfq_count_q             <= 3'd0;
      cur_valid_q             <= 1'b0;
      cur_seq_q               <= 12'd0;
      cur_start_q             <= {PTR_W{1'b0}};
      cur_ptr_q               <= {PTR_W{1'b0}};
      cur_end_q               <= {PTR_W{1'b0}};
      cur_poison_q            <= 1'b0;
      cur_next_start_q        <= {PTR_W{1'b0}};
      rs_valid_q              <= 1'b0;
      rs_tlp_dbe_q            <= 1'b0;
      rs_hdr_bad_q            <= 1'b0;
      rp_link_fail            <= 1'b0;
      dll_fo_rd_done          <= 1'b0;
      rp_evt_timeout          <= 1'b0;
      rp_evt_rollover         <= 1'b0;
      rp_evt_replay           <= 1'b0;
      rp_evt_dlp              <= 1'b0;
      rp_evt_sbe              <= 1'b0;
      rp_evt_dbe              <= 1'b0;
      rp_retrain              <= 1'b0;
    end else if (rp_clear) begin
      rp_wr_ptr_q         <= {PTR_W{1'b0}};
      rp_ack_ptr_q        <= {PTR_W{1'b0}};
      rp_tlp_start_q      <= {PTR_W{1'b0}};
      rp_nts_q            <= 12'd0;
      rp_ackd_q           <= 12'hFFF;
      rp_replay_num_q     <= 2'd0;
      rp_timer_q          <= {TIMER_W{1'b0}};
      rp_req_q            <= 1'b0;
      rp_tbl_fail_q       <= 1'b0;
      rp_base_q           <= {TBL_AW{1'b0}};
      rp_frz_q            <= 1'b0;
      rp_hold_stale_q     <= 1'b0;
      rp_hold_rd_q        <= 1'b0;
      rp_split_q          <= 1'b0;
      rp_split_rd_q       <= 1'b0;
      rp_split_stale_q    <= 1'b0;
      rp_split_tbl_q      <= 1'b0;
      rp_split_own_q      <= 1'b0;
      rp_split_mute_q     <= 1'b0;
      rp_own_rd_q         <= 1'b0;
      rd_fo_req_q         <= 1'b0;
      rd_fo_resume_q      <= 1'b0;
      rd_fo_split_q       <= 1'b0;
      rd_fo_link_q        <= 1'b0;
      rt_wait_q           <= 1'b0;
      rt_retrained_q      <= 1'b0;
      rp_purge_pend_q     <= 1'b0;
      rp_purge_rd_q       <= 1'b0;
      rp_commit           <= 1'b0;
      rd_active_q         <= 1'b0;
      rd_first_q          <= 1'b0;
      rd_to_fo_q          <= 1'b0;
      rd_fetch_inflight_q <= 1'b0;
      rd_force_q          <= 1'b0;
      pfq_count_q         <= 3'd0;
      cur_valid_q         <= 1'b0;
      rs_valid_q          <= 1'b0;
      rs_tlp_dbe_q        <= 1'b0;
      rs_hdr_bad_q        <= 1'b0;
      rp_link_fail        <= 1'b0;
      dll_fo_rd_done      <= 1'b0;
      rp_evt_timeout      <= 1'b0;
      rp_evt_rollover     <= 1'b0;
      rp_evt_replay       <= 1'b0;
      rp_evt_dlp          <= 1'b0;
      rp_evt_sbe          <= 1'b0;
      rp_evt_dbe          <= 1'b0;
      rp_retrain          <= 1'b0;
    end else begin
      // new tlps
      rp_commit <= 1'b0;
      if (rp_wr_valid) begin
        if (rp_wr_eop && rp_wr_nullify) begin
          rp_wr_ptr_q <= rp_tlp_start_q;
          rp_tail_q   <= rp_tail_start_q;
        end else begin
          rp_wr_ptr_q <= rp_wr_end;
          rp_tail_q   <= rp_wr_data[CS_DW_BITS*rp_wr_last+:CS_DW_BITS];
          if (rp_wr_eop) begin
            rp_tlp_start_q  <= rp_wr_end;
            rp_tail_start_q <= rp_wr_data[CS_DW_BITS*rp_wr_last+:CS_DW_BITS];
            rp_nts_q        <= rp_nts_q + 12'd1;
            rp_commit       <= 1'b1;
          end
        end
      end

      // ack and nak
      rp_evt_dlp <= rp_an_valid && rp_link_active && !an_in_range;
      if (an_ok && an_progress) begin
        rp_ackd_q       <= rp_an_seq;
        rp_replay_num_q <= 2'd0;
        rp_purge_pend_q <= 1'b1;
        rp_purge_seq_q  <= rp_an_seq[TBL_AW-1:0] + rp_base_q;
      end else if (rp_purge_pend_q) begin
        rp_purge_pend_q <= 1'b0;
      end
      // the other path's copies on a down split port, freed ahead of its split range
      if (rp_free_link) begin
        rp_ackd_q       <= rp_ackd_q + 12'd1;
        rp_purge_pend_q <= 1'b1;
        rp_purge_seq_q  <= rp_ackd_q[TBL_AW-1:0] + 1'b1 + rp_base_q;
      end
      if (rp_link_bad) begin
        rp_ackd_q    <= rp_nts_q - 12'd1;
        rp_ack_ptr_q <= rp_tlp_start_q;
      end
      rp_purge_rd_q <= rp_purge_pend_q;
      if (rp_purge_rd_q && !rp_tbl_dbe) rp_ack_ptr_q <= rp_tbl_rdata[PTR_W-1:0];
      if ((rp_tbl_bad && !rp_range_bad) || rd_hdr_stop) rp_tbl_fail_q <= 1'b1;
      if ((rp_tbl_bad && !rp_range_bad) || rd_hdr_stop) rp_link_fail <= 1'b1;
      else if (!rp_link_active) rp_link_fail <= 1'b0;

      // split range, a fresh read of it takes its frees
      if (rd_fo_start && rd_fo_fresh) begin
        rp_split_rd_q   <= rp_split_q;
        rp_split_mute_q <= 1'b0;
        rp_split_own_q  <= rp_split_q && rp_link_active;
        rp_split_from_q <= rp_split_seq_q;
        rp_split_nts_q  <= rp_nts_q;
      end
      rp_split_tbl_q <= rp_split_re;
      if (rp_split_tbl_q && !rp_tbl_dbe) rp_split_ptr_q <= rp_tbl_rdata[PTR_W-1:0];
      if (rp_split_re) rp_split_stale_q <= 1'b0;
      if (rp_free_split) begin
        rp_split_seq_q   <= rp_split_seq_q + 12'd1;
        rp_split_stale_q <= rp_split_seq_q != rp_split_last_q;
        if (rp_split_seq_q == rp_split_last_q) begin
          rp_split_q     <= 1'b0;
          rp_split_rd_q  <= 1'b0;
          rp_split_own_q <= 1'b0;
        end
      end
      if (rp_split_bad) begin
        rp_split_q       <= 1'b0;
        rp_split_rd_q    <= 1'b0;
        rp_split_own_q   <= 1'b0;
        rp_split_stale_q <= 1'b0;
      end

      // held range
      rp_hold_rd_q <= rp_hold_re;
      if (rp_hold_rd_q && !rp_tbl_dbe) rp_hold_ptr_q <= rp_tbl_rdata[PTR_W-1:0];
      if (rp_hold_re) rp_hold_stale_q <= 1'b0;
      if (rp_free_hit) begin
        rp_hold_seq_q   <= rp_hold_seq_q + 12'd1;
        rp_frz_q        <= rp_hold_seq_q != rp_hold_last_q;
        rp_hold_stale_q <= rp_hold_seq_q != rp_hold_last_q;
      end

      // a split port whose held range empties or is dropped holds its split range as its held range
      if (rp_hold_ends) begin
        rp_frz_q        <= 1'b0;
        rp_hold_stale_q <= 1'b0;
        if (rp_split_q && !rp_split_bad) begin
          rp_frz_q        <= 1'b1;
          rp_hold_seq_q   <= rp_split_seq_q;
          rp_hold_last_q  <= rp_split_last_q;
          rp_hold_ptr_q   <= rp_split_ptr_q;
          rp_hold_stale_q <= rp_split_stale_q || rp_split_tbl_q;
        end
        rp_split_q       <= 1'b0;
        rp_split_rd_q    <= 1'b0;
        rp_split_own_q   <= 1'b0;
        rp_split_stale_q <= 1'b0;
      end
      if (!rp_frz_q) rp_own_rd_q <= 1'b0;
      if (rd_fo_start && rp_link_active) rp_own_rd_q <= 1'b1;

      if (rp_freeze) begin
        if (rp_split_own_q) begin
          // death during the own read: back to the first copy not acknowledged, copies dropped
          rp_split_seq_q   <= rp_split_from_q + rp_split_acked;
          rp_split_stale_q <= !rp_split_gone;
          rp_split_q       <= !rp_split_gone;
          rp_split_rd_q    <= 1'b0;
          rp_split_own_q   <= 1'b0;
          rp_split_mute_q  <= 1'b1;
          rp_ackd_q        <= rp_nts_q - 12'd1;
          rp_ack_ptr_q     <= rp_tlp_start_q;
        end else if (!rp_empty && rp_frz_q && !rp_split_q) begin
          rp_split_q       <= 1'b1;
          rp_split_seq_q   <= rp_ackd_q + 12'd1;
          rp_split_last_q  <= rp_nts_q - 12'd1;
          rp_split_ptr_q   <= rp_ack_ptr_q;
          rp_split_stale_q <= 1'b0;
          rp_ackd_q        <= rp_nts_q - 12'd1;
          rp_ack_ptr_q     <= rp_tlp_start_q;
        end else if (!rp_link_extra) begin
          if (!rp_empty) begin
            rp_frz_q       <= 1'b1;
            rp_hold_last_q <= rp_nts_q - 12'd1;
          end
          if (!rp_frz_q) begin
            rp_hold_seq_q <= rp_ackd_q + 12'd1;
            rp_hold_ptr_q <= rp_ack_ptr_q;
          end
          rp_ackd_q    <= rp_nts_q - 12'd1;
          rp_ack_ptr_q <= rp_tlp_start_q;
        end
        rp_wr_ptr_q <= rp_tlp_start_q;
        rp_tail_q   <= rp_tail_start_q;
      end

      // renumbered for the new link: the held range ends just before sequence 0
      if (rp_keep) begin
        rp_nts_q        <= 12'd0;
        rp_ackd_q       <= 12'hFFF;
        rp_base_q       <= rp_base_q + rp_nts_q[TBL_AW-1:0];
        rp_hold_seq_q   <= rp_hold_seq_q - rp_nts_q;
        rp_hold_last_q  <= rp_hold_last_q - rp_nts_q;
        rp_split_seq_q  <= rp_split_seq_q - rp_nts_q;
        rp_split_last_q <= rp_split_last_q - rp_nts_q;
        rp_split_mute_q <= 1'b0;
        rp_replay_num_q <= 2'd0;
        rp_tbl_fail_q   <= 1'b0;
        rp_own_rd_q     <= 1'b0;
      end

      // The replay timer is held from a NAK or an expiry until the first
      // replayed TLP has been sent, then runs through the rest of the
      // replay (PCI Express Base Specification, Revision 4.0, section
      // 3.6.2.1). An expiry inside a replay waits at the limit for the
      // replay to end, and retraining stops the count.
      if (!rp_link_active || (rs_take && rs_eop_q && !rs_nullify && !rd_to_fo_q))
        rd_first_q <= 1'b0;
      if (rd_replay_start) rd_first_q <= 1'b1;
      if (!rp_link_active || rp_empty || (rp_req_q && !rd_rp_active) || rd_first_q || (an_ok && an_progress))
        rp_timer_q <= {TIMER_W{1'b0}};
      else if (!(rp_timer_full || rp_link_retrain)) rp_timer_q <= rp_timer_q + 1'b1;
      rp_evt_timeout <= rp_timeout;
      if (!rp_link_active || rp_empty) rp_req_q <= 1'b0;
      else if ((an_ok && rp_an_nak && an_newest != 12'd0) || rp_timeout) rp_req_q <= 1'b1;
      else if (rd_replay_go && !rd_rollover) rp_req_q <= 1'b0;

      rp_evt_replay   <= rd_counted;
      rp_evt_rollover <= rd_rollover;
      rp_retrain      <= rd_rollover;
      if (rd_counted) rp_replay_num_q <= rp_replay_num_q + 2'd1;

      // retraining after a rollover
      if (!rp_link_active || rp_empty || (rd_replay_go && !rd_rollover)) rt_retrained_q <= 1'b0;
      else if (rd_rollover) rt_retrained_q <= 1'b1;
      if (!rp_link_active || rt_done) rt_wait_q <= 1'b0;
      else if (rd_rollover) rt_wait_q <= 1'b1;
      if (rd_rollover) begin
        rt_seen_q  <= 1'b0;
        rt_count_q <= {RT_W{1'b0}};
      end else if (rt_wait_q) begin
        if (rp_link_retrain) rt_seen_q <= 1'b1;
        if (rt_count_q != RETRAIN_LIMIT[RT_W-1:0]) rt_count_q <= rt_count_q + 1'b1;
      end

      // reader
      rd_fetch_inflight_q <= fetch_go;
      if (fo_dll_rd_start || rd_fo_yield) rd_fo_req_q <= 1'b1;
      else if (rd_fo_start) rd_fo_req_q <= 1'b0;
      rd_fetch_inflight_seq_q <= rd_fetch_seq_q;
      if ((rd_cancel && !rd_fo_start) || rd_rollover || rd_hdr_stop || rd_fo_yield) begin
        rd_active_q         <= 1'b0;
        rd_fetch_inflight_q <= 1'b0;
        pfq_count_q         <= 3'd0;
        cur_valid_q         <= 1'b0;
        rs_tlp_dbe_q        <= 1'b0;
        rs_hdr_bad_q        <= 1'b0;
      end else if (rd_restart) begin
        rd_active_q         <= 1'b1;
        rd_to_fo_q          <= rd_dbe_restart ? rd_to_fo_q : rd_fo_start;
        rd_force_q          <= rd_dbe_restart;
        rd_force_seq_q      <= rs_seq_q;
        rd_fetch_inflight_q <= 1'b0;
        pfq_count_q         <= 3'd0;
        cur_valid_q         <= 1'b0;
        rs_tlp_dbe_q        <= 1'b0;
        rs_hdr_bad_q        <= 1'b0;
        if (rd_dbe_restart) begin
          rd_fetch_seq_q   <= rs_seq_q;
          cur_next_start_q <= rs_start_q;
        end else if (rd_fo_start && rd_fo_resume_q) begin
          rd_fetch_seq_q   <= rd_fo_next_seq_q;
          rd_last_seq_q    <= rd_fo_split_q ? rp_split_last_q : rp_hold_last_q;
          cur_next_start_q <= rd_fo_next_ptr_q;
        end else if (rd_fo_start && rd_fo_on_link) begin
          rd_fetch_seq_q   <= rp_ackd_q + 12'd1;
          rd_last_seq_q    <= rp_nts_q - 12'd1;
          cur_next_start_q <= rp_ack_ptr_q;
        end else if (rd_fo_start && rd_fo_on_split) begin
          rd_fetch_seq_q   <= rp_split_seq_q;
          rd_last_seq_q    <= rp_split_last_q;
          cur_next_start_q <= rp_split_ptr_q;
        end else if (rd_fo_start) begin
          rd_fetch_seq_q   <= rp_hold_seq;
          rd_last_seq_q    <= rp_hold_last_q;
          cur_next_start_q <= rp_hold_ptr;
        end else begin
          rd_fetch_seq_q   <= rp_ackd_q + 12'd1;
          rd_last_seq_q    <= rp_nts_q - 12'd1;
          cur_next_start_q <= rp_ack_ptr_q;
        end
        rd_fetch_done_q <= !rd_dbe_restart && (rd_fo_start ? !rp_frz_q && !rp_split_q : rp_empty);
        if (rd_fo_start) rd_fo_resume_q <= 1'b0;
        if (rd_fo_start && rd_fo_fresh) begin
          rd_fo_split_q <= rd_fo_on_split;
          rd_fo_link_q  <= rd_fo_on_link;
        end
      end else begin
        if (fetch_go) begin
          rd_fetch_seq_q  <= rd_fetch_seq_q + 12'd1;
          rd_fetch_done_q <= rd_fetch_seq_q == rd_last_seq_q;
        end
        if (rp_fo_bad) rd_fetch_done_q <= 1'b1;
        pfq_count_q <= pfq_count_q + {2'd0, pfq_push} - {2'd0, pfq_pop};
        if (issue_go) cur_ptr_q <= cur_ptr_q + {{(PTR_W - CW) {1'b0}}, cur_cnt};
        if (pfq_pop) begin
          cur_valid_q      <= 1'b1;
          cur_seq_q        <= pfq_seq_q[0];
          cur_start_q      <= cur_next_start_q;
          cur_ptr_q        <= cur_next_start_q;
          cur_end_q        <= pfq_end_q[0];
          cur_poison_q     <= pfq_poison_q[0] || (rd_force_q && rd_force_seq_q == pfq_seq_q[0]);
          cur_next_start_q <= pfq_end_q[0];
        end else if (issue_go && cur_last) begin
          cur_valid_q <= 1'b0;
        end
        if (rd_done) rd_active_q <= 1'b0;
      end
      dll_fo_rd_done <= rd_done && rd_to_fo_q;

      // A read of a live port resumes after a replay from the TLP after the
      // last one taken, because the TLPs taken stay held until their copies
      // commit.
      if (rd_fo_start && rd_fo_fresh) begin
        rd_fo_next_seq_q <= rd_fo_on_split ? rp_split_seq_q : rp_hold_seq;
        rd_fo_next_ptr_q <= rd_fo_on_split ? rp_split_ptr_q : rp_hold_ptr;
      end else if (rd_fo_tlp_end) begin
        rd_fo_next_seq_q <= rs_seq_q + 12'd1;
        rd_fo_next_ptr_q <= rs_end_q;
      end
      if (rd_fo_yield) rd_fo_resume_q <= 1'b1;

      // ram stage
      if (rd_restart || rd_cancel || rd_rollover || rd_hdr_stop || rd_fo_yield) rs_valid_q <= 1'b0;
      else if (issue_go) rs_valid_q <= 1'b1;
      else if (rs_take) rs_valid_q <= 1'b0;
      if (rs_take) rs_tlp_dbe_q <= !rs_eop_q && (rs_tlp_dbe_q || rs_dbe);
      if (rs_take && !rd_restart && !rd_hdr_stop) rs_hdr_bad_q <= !rs_eop_q && rs_hdr_bad;
      rp_evt_sbe <= (rs_take && rs_sbe) || (rp_tbl_used && rp_tbl_sbe);
      rp_evt_dbe <= (rs_take && rs_dbe) || rp_tbl_bad;
    end
  end

  // Prefetch queue, pushed with the table answer. The pop arrives late from
  // the transmitter, so the load of each entry is decided for both outcomes
  // and the pop selects. The data is left alone by a restart or a clear,
  // which empty the queue through its count.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < PFQ; entry = entry + 1) begin
        pfq_seq_q[entry]    <= 12'd0;
        pfq_end_q[entry]    <= {PTR_W{1'b0}};
        pfq_poison_q[entry] <= 1'b0;
      end
    end else begin
      if (pfq_pop) begin
        for (entry = 0; entry < PFQ - 1; entry = entry + 1) begin
          pfq_seq_q[entry]    <= pfq_seq_q[entry+1];
          pfq_end_q[entry]    <= pfq_end_q[entry+1];
          pfq_poison_q[entry] <= pfq_poison_q[entry+1];
        end
      end
      for (entry = 0; entry < PFQ; entry = entry + 1) begin
        if (pfq_pop ? (pfq_push && pfq_tail == entry[1:0]) : (pfq_push && pfq_count_q[1:0] == entry[1:0])) begin
          pfq_seq_q[entry]    <= rd_fetch_inflight_seq_q;
          pfq_end_q[entry]    <= rp_tbl_rdata[PTR_W-1:0];
          pfq_poison_q[entry] <= rp_tbl_rdata[CS_RST_POISON_BIT];
        end
      end
    end
  end

  // the beat's packet marks are control outputs, so they are reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_sop_q <= 1'b0;
      rs_eop_q <= 1'b0;
    end else if (issue_go) begin
      rs_sop_q <= cur_ptr_q == cur_start_q;
      rs_eop_q <= cur_last;
    end
  end

  always @(posedge clk) begin
    if (issue_go) begin
      rs_cnt_q    <= cur_cnt;
      rs_seq_q    <= cur_seq_q;
      rs_poison_q <= cur_poison_q;
      rs_rot_q    <= cur_ptr_q[BANK_AW:0];
      rs_start_q  <= cur_start_q;
      rs_end_q    <= cur_end_q;
      rs_words_q  <= rd_words[NSLOT-1:0];
    end
  end

endmodule
