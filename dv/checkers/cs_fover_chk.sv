module cs_fover_chk #(
    parameter integer NUM_SLOTS = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [      NUM_SLOTS+2:0] fo_xb_bind,
    input logic [(NUM_SLOTS+3)*3-1:0] fo_xb_hold,
    input logic [                1:0] dll_fo_active,
    input logic [                1:0] dll_fo_rply_empty,
    input logic [               23:0] dll_fo_seq_next,
    input logic [               23:0] dll_fo_seq_acked,
    input logic [                1:0] egr_fo_idle,
    input logic [                1:0] fo_egr_valid,
    input logic [                1:0] fo_egr_sop,
    input logic [                1:0] fo_egr_eop,
    input logic [             2047:0] fo_egr_data,
    input logic [                3:0] fo_egr_cls,
    input logic [                1:0] egr_fo_ready,
    input logic [                1:0] fo_dll_rd_ready,
    input logic [                1:0] fo_dll_rd_start,
    input logic [                1:0] dll_fo_unacked,
    input logic [                1:0] dll_fo_split,
    input logic [                1:0] fo_dll_free,
    input logic [                1:0] fo_dll_resume,
    input logic                       fo_ort_walk_en,
    input logic                       fo_ort_walk_path,
    input logic                       fo_cont_wo_valid,
    input logic                       fo_cont_wo_port,
    input logic [              127:0] fo_cont_wo_hdr,
    input logic                       cont_fo_wo_ready,
    input logic                       run_first,
    input logic [                1:0] run_xfer_owed
);

  // checks start one clock edge after an edge that saw the reset low. By then
  // the random initial state is gone even where the simulator sampled it in
  // the time step that applied the reset.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  genvar g;
  generate
    for (g = 2; g < NUM_SLOTS + 3; g = g + 1) begin : g_src
      // sequence number the old path would give next when the source was
      // stopped
      logic [11:0] stop_seq;
      logic        old_path;
      logic [11:0] old_next;
      logic [11:0] old_acked;
      logic        old_left;
      logic [11:0] since_stop;
      logic [11:0] unacked;
      logic        old_ok;
      assign old_path  = fo_xb_bind[g];
      assign old_next  = old_path ? dll_fo_seq_next[23:12] : dll_fo_seq_next[11:0];
      assign old_acked = old_path ? dll_fo_seq_acked[23:12] : dll_fo_seq_acked[11:0];
      assign old_left  = old_path ? (!dll_fo_active[1] || dll_fo_rply_empty[1]) :
          (!dll_fo_active[0] || dll_fo_rply_empty[0]);
      assign since_stop = old_next - stop_seq;
      assign unacked = old_next - old_acked - 12'd1;
      assign old_ok = old_left || since_stop >= unacked;
      always @(posedge clk) begin
        if (!(&fo_xb_hold[g*3+:3])) stop_seq <= old_next;
      end

      // a source changes path only while held, and leaves a path that is
      // dead or empty, or whose host has acknowledged every tlp sent before
      // the source was stopped
      a_rebind_held :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) fo_xb_bind[g] != $past(
          fo_xb_bind[g]
      ) |-> $past(
          &fo_xb_hold[g*3+:3]
      ));

      logic bind_q;
      logic old_ok_q;
      always @(posedge clk) begin
        bind_q   <= fo_xb_bind[g];
        old_ok_q <= old_ok;
      end

      a_rebind_safe :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          fo_xb_bind[g] != bind_q |-> old_ok_q);

      a_rebind_live :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) fo_xb_bind[g] != $past(
          fo_xb_bind[g]
      ) |-> (fo_xb_bind[g] ? $past(
          dll_fo_active[1]
      ) : $past(
          dll_fo_active[0]
      )));

      // the sources of a dead path are held, from the cycle after, because
      // the hold is registered
      a_dead_held :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) $past(
          fo_xb_bind[g] ? !dll_fo_active[1] : !dll_fo_active[0]
      ) |-> &fo_xb_hold[g*3+:3]);

      // posted and completion queues go together, non-posted may wait longer
      a_hold_classes :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          fo_xb_hold[g*3+0] == fo_xb_hold[g*3+2] && (!fo_xb_hold[g*3+0] || fo_xb_hold[g*3+1]));
    end

    for (g = 0; g < 2; g = g + 1) begin : g_path
      // beats of one failover tlp come without gaps, even after a dl-down,
      // and hold while not taken once its first beat is taken; an offer not
      // started may be withdrawn
      logic in_tlp;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) in_tlp <= 1'b0;
        else if (fo_egr_valid[g] && egr_fo_ready[g]) in_tlp <= !fo_egr_eop[g];
      end

      a_stream_no_gap :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          fo_egr_valid[g] && egr_fo_ready[g] && !fo_egr_eop[g] |=> fo_egr_valid[g]);

      a_stream_hold :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          fo_egr_valid[g] && !egr_fo_ready[g] && dll_fo_active[g] && in_tlp |=>
          !dll_fo_active[g] || (fo_egr_valid[g] && $stable(
          fo_egr_data[g*1024+:1024]
      ) && $stable(
          fo_egr_sop[g]
      ) && $stable(
          fo_egr_eop[g]
      ) && $stable(
          fo_egr_cls[g*2+:2]
      )));

      // a tlp starts only on a live path, and a read only where tlps are held
      a_stream_live :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) !dll_fo_active[g] && $past(
          !dll_fo_active[g]
      ) && fo_egr_valid[g] |-> !fo_egr_sop[g]);

      a_read_held :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          fo_dll_rd_start[g] |-> !dll_fo_active[g] || dll_fo_unacked[g]);

      a_free_held :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) fo_dll_free[g] |-> dll_fo_unacked[g]);

      // a read always takes the oldest range still to send, which is the
      // path's own unless the other path owes nothing
      logic oldest_q;
      always @(posedge clk) begin
        oldest_q <= run_first == g || !run_xfer_owed[1-g];
      end

      a_read_oldest :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          fo_dll_rd_start[g] |-> oldest_q);

      a_resume_down :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) fo_dll_resume[g] |-> $past(
          !dll_fo_active[g]
      ));
    end
  endgenerate

  a_stream_one :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) !(fo_egr_valid[0] && fo_egr_valid[1]));

  // a write-off names the walked path and holds until taken. One left in
  // the last walk stage is still offered in the cycle its run is abandoned.
  a_write_off_port :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      fo_cont_wo_valid |-> (fo_ort_walk_en || $past(fo_ort_walk_en)) && fo_cont_wo_port == fo_ort_walk_path);

  a_write_off_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      fo_cont_wo_valid && !cont_fo_wo_ready |=> !fo_ort_walk_en || (fo_cont_wo_valid && $stable(
      fo_cont_wo_hdr
  )));

  a_walk_path_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) fo_ort_walk_en && $past(
      fo_ort_walk_en
  ) |-> $stable(
      fo_ort_walk_path
  ));

  a_up_sources :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) fo_xb_hold[5:0] == '0 && fo_xb_bind[1:0] == '0);

  c_failover_stream :
  cover property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) fo_egr_valid[0] && egr_fo_ready[0] && fo_egr_eop[0]);

  c_write_off :
  cover property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) fo_cont_wo_valid && cont_fo_wo_ready);

endmodule

bind cs_fover cs_fover_chk #(
    .NUM_SLOTS(NUM_SLOTS)
) u_cs_fover_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fo_xb_bind       (fo_xb_bind),
    .fo_xb_hold       (fo_xb_hold),
    .dll_fo_active    (dll_fo_active),
    .dll_fo_rply_empty(dll_fo_rply_empty),
    .dll_fo_seq_next  (dll_fo_seq_next),
    .dll_fo_seq_acked (dll_fo_seq_acked),
    .egr_fo_idle      (egr_fo_idle),
    .fo_egr_valid     (fo_egr_valid),
    .fo_egr_sop       (fo_egr_sop),
    .fo_egr_eop       (fo_egr_eop),
    .fo_egr_data      (fo_egr_data),
    .fo_egr_cls       (fo_egr_cls),
    .egr_fo_ready     (egr_fo_ready),
    .fo_dll_rd_ready  (fo_dll_rd_ready),
    .fo_dll_rd_start  (fo_dll_rd_start),
    .dll_fo_unacked   (dll_fo_unacked),
    .dll_fo_split     (dll_fo_split),
    .fo_dll_free      (fo_dll_free),
    .fo_dll_resume    (fo_dll_resume),
    .fo_ort_walk_en   (fo_ort_walk_en),
    .fo_ort_walk_path (fo_ort_walk_path),
    .fo_cont_wo_valid (fo_cont_wo_valid),
    .fo_cont_wo_port  (fo_cont_wo_port),
    .fo_cont_wo_hdr   (fo_cont_wo_hdr),
    .cont_fo_wo_ready (cont_fo_wo_ready),
    .run_first        (run_first),
    .run_xfer_owed    (run_xfer_owed)
);

module cs_fover_xfer_chk #(
    parameter integer W = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              xfer_src,
    input logic              xfer_dst,
    input logic              xfer_flush,
    input logic              xfer_flushing,
    input logic              xfer_ri_sel,
    input logic [       1:0] xfer_discard,
    input logic [       1:0] dll_fo_rd_valid,
    input logic [       1:0] dll_fo_rd_sop,
    input logic [       1:0] dll_fo_rd_eop,
    input logic [2*W*32-1:0] dll_fo_rd_data,
    input logic [       1:0] dll_fo_rd_bad,
    input logic [       1:0] fo_dll_rd_ready,
    input logic [       1:0] fo_egr_valid,
    input logic [       1:0] fo_egr_sop,
    input logic [2*W*32-1:0] fo_egr_data,
    input logic [       1:0] egr_fo_ready,
    input logic              in_take,
    input logic              in_valid_q,
    input logic              flush
);

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // posted requests (MWr, Msg, MsgD) and completions are copied
  function automatic logic copied(input logic [31:0] dword);
    logic [4:0] kind;
    kind = dword[28:24];
    return (dword[30] && kind == 5'b00000) || kind[4:3] == 2'b10 || kind == 5'b01010 ||
        kind == 5'b01011;
  endfunction

  // Headers of the copies owed, in held order: a TLP read whole and good,
  // of a copied kind, and not dropped by a flush or a discard.
  logic [127:0] owed[$];
  logic [127:0] in_hdr_q;
  logic         in_mid_q;
  logic         lost_q;
  wire  [W*32-1:0] in_beat = dll_fo_rd_data[xfer_src*W*32+:W*32];
  wire  in_sop = dll_fo_rd_sop[xfer_src];
  wire  [127:0] in_hdr = in_sop ? in_beat[127:0] : in_hdr_q;
  wire  flush_asked = xfer_flush || xfer_flushing;
  wire  discarded = dll_fo_rd_valid[xfer_src] && fo_dll_rd_ready[xfer_src] && xfer_discard[xfer_src];
  wire  lost = (!in_sop && lost_q) || flush_asked;
  wire  [W*32-1:0] out_beat = fo_egr_data[xfer_dst*W*32+:W*32];
  wire  out_first = fo_egr_valid[xfer_dst] && egr_fo_ready[xfer_dst] && !xfer_ri_sel && fo_egr_sop[xfer_dst];
  logic order_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_mid_q <= 1'b0;
      lost_q   <= 1'b0;
      owed.delete();
    end else begin
      if (in_take) begin
        in_hdr_q <= in_hdr;
        in_mid_q <= !dll_fo_rd_eop[xfer_src];
        if (dll_fo_rd_eop[xfer_src] && !dll_fo_rd_bad[xfer_src] && copied(in_hdr[31:0]) && !lost && !flush)
          owed.push_back(in_hdr);
      end
      lost_q <= (in_take ? lost : lost_q) || discarded || (flush && (in_mid_q || in_take));
      if (flush) owed.delete();
      else if (out_first && owed.size() > 0) void'(owed.pop_front());
    end
  end

  always_comb order_ok = owed.size() > 0 && owed[0] == out_beat[127:0];

  // no non-posted request is copied, and copies leave in held order
  a_copy_posted :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) out_first |-> copied(
      out_beat[31:0]
  ));

  a_copy_order :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) out_first |-> order_ok);

endmodule

bind cs_fover_xfer cs_fover_xfer_chk #(.W(W)) u_cs_fover_xfer_chk (.*);
