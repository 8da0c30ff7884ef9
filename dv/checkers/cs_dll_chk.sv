module cs_dll_chk #(
    parameter integer W  = 16,
    parameter integer CW = $clog2(W) + 1
) (
    input wire            clk,
    input wire            rst_n,
    input wire            link_up,
    input wire            link_retrain,
    input wire            retrain_req,
    input wire            dl_down,
    input wire            tx_valid,
    input wire            tx_ready,
    input wire [W*32-1:0] tx_data,
    input wire [   W-1:0] tx_dw_valid,
    input wire [ W/4-1:0] tx_sop,
    input wire [ W/4-1:0] tx_dllp,
    input wire [   W-1:0] tx_eop,
    input wire [   W-1:0] tx_edb,
    input wire            egr_dll_valid,
    input wire            egr_dll_sop,
    input wire            egr_dll_eop,
    input wire            egr_dll_nullify,
    input wire            dll_egr_ready,
    input wire            dll_egr_commit,
    input wire            dll_egr_active,
    input wire            dll_ing_valid,
    input wire            dll_ing_sop,
    input wire            dll_ing_eop,
    input wire [W*32-1:0] dll_ing_data,
    input wire [  CW-1:0] dll_ing_cnt,
    input wire            dll_ing_bad,
    input wire            ing_dll_ready,
    input wire            dll_fo_rd_valid,
    input wire            dll_fo_rd_sop,
    input wire            dll_fo_rd_eop,
    input wire [W*32-1:0] dll_fo_rd_data,
    input wire            fo_dll_rd_ready,
    input wire            fo_dll_rd_start,
    input wire            dll_fo_rd_done
);

  // checks start one clock edge after an edge that saw the reset low. By then
  // the random initial state is gone even where the simulator sampled it in
  // the time step that applied the reset.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam integer S = W / 4;

  // transmit stream decode
  reg            tx_open;
  reg            tx_open_next;
  reg            tx_start_shape_ok;
  reg            tx_acknak_seen;
  reg     [11:0] tx_acknak_seq;
  reg            tx_acknak_order_ok;
  reg            tx_acknak_any;
  reg     [11:0] tx_acknak_last;
  reg     [11:0] tx_acknak_diff;
  integer        segment;
  integer        dword;
  integer        start_dword;

  always @(*) begin
    start_dword = -1;
    for (segment = 0; segment < S; segment = segment + 1) begin
      if (tx_sop[segment]) start_dword = 4 * segment;
    end
    if (start_dword >= 0) begin
      tx_open_next = 1'b1;
      for (dword = 0; dword < W; dword = dword + 1) begin
        if (dword >= start_dword && tx_eop[dword]) tx_open_next = 1'b0;
      end
    end else begin
      tx_open_next = tx_open && (tx_eop == {W{1'b0}});
    end

    tx_start_shape_ok = 1'b1;
    for (segment = 0; segment < S; segment = segment + 1) begin
      if ((tx_sop[segment] || tx_dllp[segment]) && !tx_dw_valid[4*segment])
        tx_start_shape_ok = 1'b0;
      if (tx_dllp[segment]) begin
        if (tx_dw_valid[4*segment+:2] != 2'b11) tx_start_shape_ok = 1'b0;
        if (tx_dw_valid[4*segment+2+:2] != 2'b00) tx_start_shape_ok = 1'b0;
        if (tx_eop[4*segment+:4] != 4'b0000) tx_start_shape_ok = 1'b0;
      end
    end

    // ack and nak dllps in segment order
    tx_acknak_order_ok = 1'b1;
    tx_acknak_diff = 12'd0;
    tx_acknak_any = tx_acknak_seen;
    tx_acknak_last = tx_acknak_seq;
    for (segment = 0; segment < S; segment = segment + 1) begin
      if (tx_dllp[segment] && (tx_data[128*segment+24+:8] == 8'h00 || tx_data[128*segment+24+:8] == 8'h10)) begin
        tx_acknak_diff = tx_data[128*segment+:12] - tx_acknak_last;
        if (tx_acknak_any && tx_acknak_diff[11]) tx_acknak_order_ok = 1'b0;
        tx_acknak_any  = 1'b1;
        tx_acknak_last = tx_data[128*segment+:12];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_open <= 1'b0;
      tx_acknak_seen <= 1'b0;
      tx_acknak_seq <= 12'd0;
    end else if (!link_up) begin
      tx_open <= 1'b0;
      tx_acknak_seen <= 1'b0;
    end else if (tx_valid && tx_ready) begin
      tx_open <= tx_open_next;
      tx_acknak_seen <= tx_acknak_any;
      tx_acknak_seq <= tx_acknak_last;
    end
  end

  // egress stream and commits
  reg         egr_open;
  reg  [15:0] egr_outstanding;
  wire        egr_take = egr_dll_valid && dll_egr_ready;
  wire        egr_done = egr_take && egr_dll_eop && !egr_dll_nullify;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_open <= 1'b0;
      egr_outstanding <= 16'd0;
    end else begin
      if (egr_take) egr_open <= !egr_dll_eop;
      egr_outstanding <= egr_outstanding + {15'd0, egr_done} - {15'd0, dll_egr_commit};
    end
  end

  // retraining after a rollover, as the port learns it
  localparam integer RETRAIN_WAIT = 32;
  localparam integer RETRAIN_LIMIT = 4096;
  reg        rt_wait;
  reg        rt_seen;
  reg [12:0] rt_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_wait   <= 1'b0;
      rt_seen   <= 1'b0;
      rt_cycles <= 13'd0;
    end else if (retrain_req) begin
      rt_wait   <= 1'b1;
      rt_seen   <= 1'b0;
      rt_cycles <= 13'd0;
    end else if (rt_wait) begin
      rt_cycles <= rt_cycles + 13'd1;
      if (link_retrain) rt_seen <= 1'b1;
      if (!link_up || rt_cycles >= RETRAIN_LIMIT - 1
          || (!link_retrain && (rt_seen || rt_cycles >= RETRAIN_WAIT - 1)))
        rt_wait <= 1'b0;
    end
  end

  // ingress stream
  reg ing_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ing_open <= 1'b0;
    else if (dll_ing_valid && ing_dll_ready) ing_open <= !dll_ing_eop;
  end

  // transmit rules
  a_tx_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) tx_open && tx_ready && link_up |-> tx_valid);

  a_tx_one_tlp_start :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) tx_valid |-> $onehot0(
      tx_sop
  ));

  a_tx_one_start_per_segment :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) tx_valid |-> (tx_sop & tx_dllp) == {S{1'b0}});

  a_tx_start_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) tx_valid |-> tx_start_shape_ok);

  a_tx_edb_on_eop :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) tx_valid |-> (tx_edb & ~tx_eop) == {W{1'b0}});

  a_tx_no_tlp_start_inactive :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) tx_valid && tx_sop != {S{1'b0}} && link_up |-> dll_egr_active);

  a_tx_acknak_order :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) tx_valid && link_up |-> tx_acknak_order_ok);

  // link state
  a_active_not_down :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) dll_egr_active |-> !dl_down);

  a_down_without_link :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) !link_up |=> dl_down);

  // egress handshake and commits
  a_egr_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) egr_open |-> egr_dll_valid);

  a_egr_first_beat_sop :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) egr_dll_valid && !egr_open |-> egr_dll_sop);

  a_egr_no_start_inactive :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) egr_dll_valid && !egr_open && !dll_egr_active |-> !dll_egr_ready);

  a_no_egress_start_while_retraining :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) rt_wait && egr_dll_valid && !egr_open |-> !dll_egr_ready);

  a_commit_not_above_accepted :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) dll_egr_commit |-> egr_outstanding != 16'd0);

  // ingress handshake
  a_ing_held :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) dll_ing_valid && !ing_dll_ready |=> dll_ing_valid && $stable(
      dll_ing_sop
  ) && $stable(
      dll_ing_eop
  ) && $stable(
      dll_ing_data
  ));

  a_ing_sop_outside_tlp :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) dll_ing_valid |-> dll_ing_sop == !ing_open);

  // failover read handshake
  a_fo_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) dll_fo_rd_valid && !fo_dll_rd_ready |=> dll_fo_rd_valid && $stable(
      dll_fo_rd_sop
  ) && $stable(
      dll_fo_rd_eop
  ) && $stable(
      dll_fo_rd_data
  ));

  // the failover engine relies on whole TLPs, read between a start and its done
  reg fo_reading;
  reg fo_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_reading <= 1'b0;
      fo_open    <= 1'b0;
    end else begin
      fo_reading <= (fo_reading || fo_dll_rd_start) && !dll_fo_rd_done;
      if (dll_fo_rd_valid && fo_dll_rd_ready) fo_open <= !dll_fo_rd_eop;
    end
  end

  a_fo_rd_in_read :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) dll_fo_rd_valid |-> fo_reading);

  a_fo_rd_whole :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) dll_fo_rd_valid |-> dll_fo_rd_sop == !fo_open);

  a_fo_rd_done_between :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) dll_fo_rd_done |-> fo_reading && !fo_open && !dll_fo_rd_valid);

  // beat sizes of the receive stream, where a TLP cut right behind its
  // sequence dword ends bad in an empty first beat
  a_ing_first_beat_cnt :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) dll_ing_valid && dll_ing_sop |-> dll_ing_eop ? (dll_ing_cnt != 0 || dll_ing_bad) && dll_ing_cnt < W : dll_ing_cnt == W - 1);

  a_ing_later_beat_cnt :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) dll_ing_valid && !dll_ing_sop |-> dll_ing_eop ? dll_ing_cnt <= W : dll_ing_cnt == W);

endmodule

bind cs_dll cs_dll_chk #(.W(W)) u_cs_dll_chk (.*);

module cs_dll_rply_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [11:0] rp_nts_q,
    input wire [11:0] rp_ackd_q,
    input wire [11:0] rp_kept,
    input wire        rp_keep,
    input wire        rp_empty,
    input wire        rp_frz_q,
    input wire [11:0] rp_hold_seq,
    input wire [11:0] rp_hold_last_q,
    input wire        rp_split_q,
    input wire        rp_split_rd_q,
    input wire        rp_split_own_q,
    input wire [11:0] rp_split_seq_q,
    input wire [11:0] rp_split_last_q,
    input wire        rp_replay_busy,
    input wire        rp_out_valid,
    input wire        rp_out_sop,
    input wire        rp_out_take,
    input wire [11:0] rp_out_seq
);

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // The specification stops new TLPs once NEXT_TRANSMIT_SEQ is 2048 ahead of
  // ACKD_SEQ, so at most 2047 TLPs are unacknowledged, held TLPs included.
  wire [11:0] unacked = rp_nts_q - rp_ackd_q - 12'd1;

  a_window_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      unacked <= 12'd2047 && rp_kept <= 12'd2047);

  // kept ranges in sequence order: held range, split range, link range
  wire [11:0] held = rp_hold_last_q - rp_hold_seq + 12'd1;
  wire [11:0] live_from = rp_ackd_q + 12'd1 - rp_hold_seq;
  wire [11:0] split_from = rp_split_seq_q - rp_hold_seq;
  wire [11:0] split_to = rp_split_last_q + 12'd1 - rp_hold_seq;

  a_split_between :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) rp_split_q |->
      rp_frz_q && held <= split_from && split_from < split_to && split_to <= live_from);

  a_split_frees_with_range :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      (rp_split_rd_q || rp_split_own_q) |-> rp_split_q);

  // another path's copies in the link range would be lost to the renumbering
  a_resume_link_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) rp_keep |-> rp_empty);

  // A replay never skips an unacknowledged TLP: it starts at or before the
  // oldest unacknowledged TLP and not before the oldest one when it was
  // asked for, and each later TLP follows the one before it or the replay
  // starts again at or before the oldest unacknowledged TLP.
  logic        busy_d;
  logic        first_q;
  logic [11:0] oldest_q;
  logic [11:0] last_q;
  wire         replayed = rp_out_valid && rp_out_sop && rp_out_take;
  wire         starting = rp_replay_busy && !busy_d;
  wire  [11:0] oldest = starting ? rp_ackd_q + 12'd1 : oldest_q;
  wire  [11:0] behind_oldest = rp_ackd_q + 12'd1 - rp_out_seq;
  wire  [11:0] after_request = rp_out_seq - oldest;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_d  <= 1'b0;
      first_q <= 1'b0;
    end else begin
      busy_d <= rp_replay_busy;
      if (starting) begin
        first_q  <= 1'b1;
        oldest_q <= rp_ackd_q + 12'd1;
      end
      if (replayed) begin
        first_q <= 1'b0;
        last_q  <= rp_out_seq;
      end
    end
  end

  a_replay_no_skip :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) replayed |->
      ((first_q || starting) ? behind_oldest < 12'd2048 && after_request < 12'd2048 :
      rp_out_seq == last_q + 12'd1 || behind_oldest < 12'd2048));

endmodule

bind cs_dll_rply cs_dll_rply_chk u_cs_dll_rply_chk (.*);
