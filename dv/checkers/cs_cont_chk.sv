module cs_cont_chk #(
    parameter integer NUM_SLOTS = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [       NUM_SLOTS-1:0] cont_link_disable,
    input logic [       NUM_SLOTS-1:0] cont_egr_drain,
    input logic [       NUM_SLOTS-1:0] cont_ort_walk_en,
    input logic [       NUM_SLOTS-1:0] cont_cfg_contained,
    input logic [    NUM_SLOTS*16-1:0] cont_cfg_status,
    input logic [       NUM_SLOTS-1:0] cont_egr_hold,
    input logic [       NUM_SLOTS-1:0] egr_cont_np_valid,
    input logic [       NUM_SLOTS-1:0] cont_egr_np_ready,
    input logic [       NUM_SLOTS-1:0] ort_cont_walk_valid,
    input logic [       NUM_SLOTS-1:0] cont_ort_walk_ready,
    input logic [       NUM_SLOTS+1:0] cont_ing_inj_valid,
    input logic [(NUM_SLOTS+2)*96-1:0] cont_ing_inj_hdr,
    input logic [       NUM_SLOTS+1:0] cont_ing_inj_track,
    input logic [       NUM_SLOTS+1:0] ing_cont_inj_ready,
    input logic                        fo_cont_wo_valid,
    input logic                        cont_fo_wo_ready,
    input logic [       NUM_SLOTS+1:0] egr_cont_err_valid,
    input logic [       NUM_SLOTS+1:0] cont_egr_err_ready,
    input logic                        fo_cont_wo_port,
    input logic [             128-1:0] fo_cont_wo_hdr,
    input logic [   NUM_SLOTS*128-1:0] egr_cont_np_hdr,
    input logic [   NUM_SLOTS*128-1:0] ort_cont_walk_hdr,
    input logic [(NUM_SLOTS+2)*128-1:0] egr_cont_err_hdr
);

  // checks start one clock edge after an edge that saw the reset low. By then
  // the random initial state is gone even where the simulator sampled it in
  // the time step that applied the reset.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // a contained link is held disabled and its egress drained
  a_disable :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) cont_link_disable == cont_cfg_contained);

  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      (cont_cfg_contained & ~cont_egr_drain) == '0);

  a_walk_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) cont_ort_walk_en == cont_egr_drain);

  a_wo_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      fo_cont_wo_valid && cont_fo_wo_ready |=> |cont_ing_inj_valid[1:0]);

  // requests taken per injection port: write-offs and damaged requests at
  // UP0 and UP1, tracker entries, drained and damaged requests at the slots
  logic [NUM_SLOTS+1:0] take;
  logic [NUM_SLOTS+1:0] take_track;
  logic [        127:0] take_hdr  [NUM_SLOTS+2];
  logic [NUM_SLOTS+1:0] offer_track;
  logic [NUM_SLOTS+1:0] offer_new;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      take_track[p] = fo_cont_wo_valid && fo_cont_wo_port == p[0] && cont_fo_wo_ready;
      take[p] = take_track[p] || (egr_cont_err_valid[p] && cont_egr_err_ready[p]);
      take_hdr[p] = take_track[p] ? fo_cont_wo_hdr : egr_cont_err_hdr[p*128+:128];
      offer_track[p] = fo_cont_wo_valid && fo_cont_wo_port == p[0];
      offer_new[p] = egr_cont_err_valid[p];
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      take_track[2+s] = ort_cont_walk_valid[s] && cont_ort_walk_ready[s];
      take[2+s] = take_track[2+s] || (egr_cont_np_valid[s] && cont_egr_np_ready[s]) ||
          (egr_cont_err_valid[2+s] && cont_egr_err_ready[2+s]);
      take_hdr[2+s] = take_track[2+s] ? ort_cont_walk_hdr[s*128+:128] :
          egr_cont_err_valid[2+s] ? egr_cont_err_hdr[(2+s)*128+:128] : egr_cont_np_hdr[s*128+:128];
      offer_track[2+s] = ort_cont_walk_valid[s];
      offer_new[2+s] = egr_cont_err_valid[2+s] || (egr_cont_np_valid[s] && cont_egr_drain[s]);
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_SLOTS; g = g + 1) begin : g_slot
      // drained requests are taken only while the slot drains
      a_np_drain :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          cont_egr_np_ready[g] |-> cont_egr_drain[g]);

      // quiesce states: the hold only on a live slot, quiesced only while contained
      a_hold_live :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          cont_egr_hold[g] |-> !cont_cfg_contained[g] && cont_cfg_status[16*g+2]);

      a_quiesced_contained :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          cont_cfg_status[16*g+3] |-> cont_cfg_contained[g] && !cont_cfg_status[16*g+2]);

      a_status_contained :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          cont_cfg_status[16*g] == cont_cfg_contained[g]);

      a_walk_en :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          cont_ort_walk_ready[g] && ort_cont_walk_valid[g] |-> cont_ort_walk_en[g]);

      // one completion per accepted request, one cycle later
      a_np_answer :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          egr_cont_np_valid[g] && cont_egr_np_ready[g] |=> cont_ing_inj_valid[2+g] &&
          !cont_ing_inj_track[2+g]);

      // the egress offers a drained and a damaged request from its ring head,
      // so the two share the untracked source
      a_err_np_apart :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          egr_cont_err_valid[2+g] |-> !(egr_cont_np_valid[g] && cont_egr_drain[g]));

      a_walk_answer :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          ort_cont_walk_valid[g] && cont_ort_walk_ready[g] |=> cont_ing_inj_valid[2+g] &&
          cont_ing_inj_track[2+g]);
    end
    for (g = 0; g < NUM_SLOTS + 2; g = g + 1) begin : g_port
      // one completion for every request taken, with its requester ID and
      // tag, tracked exactly when the request came from a tracker entry
      logic [ 1:0] owed_q;
      logic [25:0] owed_key_q;
      logic        owed_track_q;
      wire  [95:0] cpl = cont_ing_inj_hdr[g*96+:96];
      wire  [25:0] cpl_key = {cpl[95:80], cpl[23], cpl[19], cpl[79:72]};
      wire  [25:0] req_key = {take_hdr[g][63:48], take_hdr[g][23], take_hdr[g][19], take_hdr[g][47:40]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) owed_q <= 2'd0;
        else owed_q <= owed_q + take[g] - (cont_ing_inj_valid[g] && ing_cont_inj_ready[g]);
      end

      always @(posedge clk) begin
        if (take[g]) begin
          owed_key_q   <= req_key;
          owed_track_q <= take_track[g];
        end
      end

      a_one_completion :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          owed_q <= 2'd1 && cont_ing_inj_valid[g] == (owed_q == 2'd1));

      a_completion_key :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          cont_ing_inj_valid[g] |-> cpl_key == owed_key_q && cont_ing_inj_track[g] == owed_track_q);

      // a damaged request is answered without the tracker lookup
      a_err_answer :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          egr_cont_err_valid[g] && cont_egr_err_ready[g] |=> cont_ing_inj_valid[g] &&
          !cont_ing_inj_track[g]);

      // turns between the sources: a take that finds both offering goes to
      // the source passed over at the previous such take
      logic turn_seen_q;
      logic turn_track_q;
      wire  take_both = take[g] && offer_track[g] && offer_new[g];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) turn_seen_q <= 1'b0;
        else if (take_both) turn_seen_q <= 1'b1;
      end

      always @(posedge clk) begin
        if (take_both) turn_track_q <= take_track[g];
      end

      a_turns :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          take_both && turn_seen_q |-> take_track[g] != turn_track_q);

      // an injection holds until the ingress takes it
      a_inj_hold :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          cont_ing_inj_valid[g] && !ing_cont_inj_ready[g] |=> cont_ing_inj_valid[g] &&
          $stable(
          cont_ing_inj_hdr[g*96+:96]
      ) && $stable(
          cont_ing_inj_track[g]
      ));
    end
  endgenerate

endmodule

bind cs_cont cs_cont_chk #(
    .NUM_SLOTS(NUM_SLOTS)
) u_cs_cont_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cont_link_disable  (cont_link_disable),
    .cont_egr_drain     (cont_egr_drain),
    .cont_ort_walk_en   (cont_ort_walk_en),
    .cont_cfg_contained (cont_cfg_contained),
    .cont_cfg_status    (cont_cfg_status),
    .cont_egr_hold      (cont_egr_hold),
    .egr_cont_np_valid  (egr_cont_np_valid),
    .cont_egr_np_ready  (cont_egr_np_ready),
    .ort_cont_walk_valid(ort_cont_walk_valid),
    .cont_ort_walk_ready(cont_ort_walk_ready),
    .cont_ing_inj_valid (cont_ing_inj_valid),
    .cont_ing_inj_hdr   (cont_ing_inj_hdr),
    .cont_ing_inj_track (cont_ing_inj_track),
    .ing_cont_inj_ready (ing_cont_inj_ready),
    .fo_cont_wo_valid   (fo_cont_wo_valid),
    .cont_fo_wo_ready   (cont_fo_wo_ready),
    .egr_cont_err_valid (egr_cont_err_valid),
    .cont_egr_err_ready (cont_egr_err_ready),
    .fo_cont_wo_port    (fo_cont_wo_port),
    .fo_cont_wo_hdr     (fo_cont_wo_hdr),
    .egr_cont_np_hdr    (egr_cont_np_hdr),
    .ort_cont_walk_hdr  (ort_cont_walk_hdr),
    .egr_cont_err_hdr   (egr_cont_err_hdr)
);
