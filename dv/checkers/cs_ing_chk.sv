module cs_ing_chk #(
    parameter integer W = 16,
    parameter integer NW = 1,
    parameter integer NUM_SLOTS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire ing_dll_ready,
    input wire ing_cfg_ready,
    input wire cont_ing_inj_valid,
    input wire ing_cont_inj_ready,

    input wire [    NW-1:0] ing_sb_wr_req,
    input wire [    NW-1:0] sb_ing_wr_gnt,
    input wire [NW*512-1:0] ing_sb_wr_data,
    input wire [ NW*16-1:0] ing_sb_wr_par,

    input wire                   voq_ing_link_ready,
    input wire                   ing_voq_link_valid,
    input wire [          319:0] ing_voq_link_desc,
    input wire [NUM_SLOTS+2-1:0] ing_voq_link_tmask,
    input wire                   link_held,
    input wire                   ing_voq_close_valid,
    input wire [            7:0] ing_voq_close_idx,
    input wire                   ing_voq_close_bad,
    input wire [           31:0] ing_voq_close_digest,
    input wire                   ing_voq_drop_valid,
    input wire                   voq_ing_drop_ready,
    input wire [           95:0] ing_voq_drop_cells,
    input wire [            3:0] ing_voq_drop_ncell,
    input wire [            1:0] ing_voq_drop_cls,
    input wire [           58:0] ing_ct,

    input wire ing_ort_lk_valid,
    input wire ort_ing_lk_done,
    input wire ort_ing_lk_hit,
    input wire ort_ing_lk_wait,
    input wire ort_ing_lk_park,
    input wire park_put,
    input wire [2:0] park_count,
    input wire [1:0] park_hold,
    input wire [1:0] queue_hold,
    input wire       queue_hold_own,
    input wire       ing_ort_lk_final,
    input wire       park_op_link,
    input wire       park_op_dropped,

    input wire       in_tlp_q,
    input wire [3:0] tlp_count_q,
    input wire [3:0] chunk_count_q,
    input wire [3:0] info_wr_q,
    input wire [3:0] info_rd_q,
    input wire [3:0] lk_ptr_q,
    input wire [3:0] end_wr_q,
    input wire [3:0] end_rd_q,
    input wire [3:0] ecrc_wr_q,
    input wire [3:0] ecrc_rd_q,
    input wire       open_q,

    input wire [11:0] head_copy,
    input wire [ 1:0] entry_cls,
    input wire [ 8:0] entry_rcred,
    input wire        entry_inj
);

  // checks start one clock edge after an edge that saw the reset low. By then
  // the random initial state is gone even where the simulator sampled it in
  // the time step that applied the reset.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // a reset that fell in an earlier time step has cleared the flops before
  // the next clock edge, so the quiet check also covers that first edge
  realtime reset_fell_at;
  logic reset_fell;
  initial reset_fell = 1'b0;
  always @(negedge rst_n) begin
    reset_fell_at = $realtime;
    reset_fell = 1'b1;
  end

  `include "cs_params.vh"
  `include "cs_desc.vh"

  localparam integer OPEN = CS_CT_OPEN_BIT;
  localparam integer CLOSED = CS_CT_CLOSED_BIT;

  wire [3:0] info_used = info_wr_q - info_rd_q;
  wire [3:0] lk_ahead = lk_ptr_q - info_rd_q;
  wire [3:0] end_used = end_wr_q - end_rd_q;
  wire [3:0] ecrc_used = ecrc_wr_q - ecrc_rd_q;
  wire [3:0] ct_cells = ing_ct[CS_CT_NCELLS_LSB+:4];
  wire [7:0] ct_idx = ing_ct[CS_CT_IDX_LSB+:8];

  // nothing is taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(
      reset_seen
  ) && !(reset_fell && reset_fell_at < $realtime)) !rst_n |-> !ing_dll_ready && !ing_cfg_ready &&
      !ing_cont_inj_ready && !ing_voq_link_valid && ing_sb_wr_req == '0);

  // receive side
  a_inj_between_tlps :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_cont_inj_ready |-> !in_tlp_q);
  a_inj_priority :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) cont_ing_inj_valid && ing_cont_inj_ready |-> !ing_dll_ready);
  a_tlp_count :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) tlp_count_q <= 4'd8);

  // cell writers
  genvar w;
  generate
    for (w = 0; w < NW; w = w + 1) begin : g_writer
      a_req_held :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
          reset_seen
      )) ing_sb_wr_req[w] |=> sb_ing_wr_gnt[w] || ing_sb_wr_req[w]);
      a_data_held :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
          reset_seen
      )) ing_sb_wr_req[w] ##1 !sb_ing_wr_gnt[w] |=> $stable(
          ing_sb_wr_data[w*512+:512]
      ));
      a_gnt_after_req :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
          reset_seen
      )) sb_ing_wr_gnt[w] |-> $past(
          ing_sb_wr_req[w]
      ));

      // the shared buffer checks the dword parity of every granted write
      logic [15:0] data_par;
      always_comb begin
        for (int d = 0; d < 16; d++) data_par[d] = ^ing_sb_wr_data[w*512+32*d+:32];
      end
      a_wr_parity :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
          reset_seen
      )) sb_ing_wr_gnt[w] |-> ing_sb_wr_par[w*16+:16] == data_par);
    end
  endgenerate
  a_chunk_count :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) chunk_count_q <= 4'd8);

  // descriptors
  a_link_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_voq_link_valid |-> voq_ing_link_ready);
  a_link_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_voq_link_valid |-> ing_voq_link_desc[CS_D_HPAR_LSB+:4] ==
      {^ing_voq_link_desc[96+:32], ^ing_voq_link_desc[64+:32], ^ing_voq_link_desc[32+:32],
       ^ing_voq_link_desc[0+:32]});
  // the output stage holds a refused link unchanged
  a_link_held :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) link_held |=> $stable(
      ing_voq_link_desc
  ) && $stable(
      ing_voq_link_tmask
  ));
  a_one_open :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_voq_link_valid && ing_voq_link_desc[CS_D_CT_BIT] |-> !open_q);
  a_ct_opens :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_voq_link_valid && ing_voq_link_desc[CS_D_CT_BIT] |=> ing_ct[OPEN]);
  a_close_when_open :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_voq_close_valid |-> !open_q && $past(
      open_q
  ));
  a_close_shown :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_voq_close_valid |-> ing_ct[CLOSED] && !ing_ct[OPEN] && ct_idx == ing_voq_close_idx &&
      ing_ct[CS_CT_BAD_BIT] == ing_voq_close_bad &&
      ing_ct[CS_CT_DIGEST_LSB+:CS_CT_DIGEST_W] == ing_voq_close_digest);
  a_ct_marks :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) !(ing_ct[OPEN] && ing_ct[CLOSED]));
  a_ct_grows :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_ct[OPEN] && $past(
      ing_ct[OPEN]
  ) && ct_idx == $past(
      ct_idx
  ) |-> ct_cells >= $past(
      ct_cells
  ) && ct_cells <= $past(
      ct_cells
  ) + 4'd1);
  a_ct_idx_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) open_q && $past(
      open_q
  ) |-> $stable(
      ct_idx
  ));
  a_drop_cells :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_voq_drop_valid |-> ing_voq_drop_ncell != 4'd0 && ing_voq_drop_ncell <= 4'd8);
  a_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_voq_drop_valid && !voq_ing_drop_ready |=> ing_voq_drop_valid && $stable(
      {ing_voq_drop_cells, ing_voq_drop_ncell, ing_voq_drop_cls}
  ));
  a_info_used :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) info_used <= 4'd8);
  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) info_used != 4'd0 |-> head_copy == {entry_cls, entry_rcred, entry_inj});
  a_lookup_behind_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) lk_ahead <= info_used);

  // every ECRC verdict follows the end record of its TLP
  a_end_used :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) end_used <= 4'd8);
  a_ecrc_used :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ecrc_used <= end_used);

  // tracker
  a_lookup_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_ort_lk_valid |-> ##CS_ORT_LK_LAT ort_ing_lk_done);
  a_answer_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ort_ing_lk_done |-> !(ort_ing_lk_hit && ort_ing_lk_wait));
  a_park_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ort_ing_lk_park |-> ort_ing_lk_done && !ort_ing_lk_hit);
  // a lookup the ingress gives up neither passes nor parks
  a_given_up :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) ing_ort_lk_valid && ing_ort_lk_final |-> ##CS_ORT_LK_LAT !ort_ing_lk_hit && !ort_ing_lk_park);

  // every park answer the ingress keeps finds a free slot
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) park_put |-> park_count < 3'd4);

  // A drain is held only by parked TLPs and kept entries of the TLP queue,
  // and none that a discard drops leaves for the queues. A kept entry never
  // belongs to the port's own path.
  a_park_held :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) park_hold != 2'b00 |-> park_count != 3'd0 || queue_hold != 2'b00);
  a_kept_other_path :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) !queue_hold_own);
  a_park_discard_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      reset_seen
  )) park_op_link |-> !park_op_dropped);

endmodule

bind cs_ing cs_ing_chk #(
    .W        (W),
    .NW       (NW),
    .NUM_SLOTS(NUM_SLOTS)
) u_cs_ing_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ing_dll_ready       (ing_dll_ready),
    .ing_cfg_ready       (ing_cfg_ready),
    .cont_ing_inj_valid  (cont_ing_inj_valid),
    .ing_cont_inj_ready  (ing_cont_inj_ready),
    .ing_sb_wr_req       (ing_sb_wr_req),
    .sb_ing_wr_gnt       (sb_ing_wr_gnt),
    .ing_sb_wr_data      (ing_sb_wr_data),
    .ing_sb_wr_par       (ing_sb_wr_par),
    .voq_ing_link_ready  (voq_ing_link_ready),
    .ing_voq_link_valid  (ing_voq_link_valid),
    .ing_voq_link_desc   (ing_voq_link_desc),
    .ing_voq_link_tmask  (ing_voq_link_tmask),
    .link_held           (u_link.stall && !u_link.void_now),
    .ing_voq_close_valid (ing_voq_close_valid),
    .ing_voq_close_idx   (ing_voq_close_idx),
    .ing_voq_close_bad   (ing_voq_close_bad),
    .ing_voq_close_digest(ing_voq_close_digest),
    .ing_voq_drop_valid  (ing_voq_drop_valid),
    .voq_ing_drop_ready  (voq_ing_drop_ready),
    .ing_voq_drop_cells  (ing_voq_drop_cells),
    .ing_voq_drop_ncell  (ing_voq_drop_ncell),
    .ing_voq_drop_cls    (ing_voq_drop_cls),
    .ing_ct              (ing_ct),
    .ing_ort_lk_valid    (ing_ort_lk_valid),
    .ort_ing_lk_done     (ort_ing_lk_done),
    .ort_ing_lk_hit      (ort_ing_lk_hit),
    .ort_ing_lk_wait     (ort_ing_lk_wait),
    .ort_ing_lk_park     (ort_ing_lk_park),
    .park_put            (u_link.park_put),
    .park_count          (u_link.park_count),
    .park_hold           (u_link.park_hold),
    .queue_hold          (u_link.queue_hold),
    .queue_hold_own      (u_link.queue_hold[PORT==1]),
    .ing_ort_lk_final    (ing_ort_lk_final),
    .park_op_link        (u_link.op_link),
    .park_op_dropped     (u_link.park_run[u_link.retry_slot_q] && u_link.park_discard[u_link.op_path]),
    .in_tlp_q            (u_rx.in_tlp_q),
    .tlp_count_q         (u_rx.tlp_count_q),
    .chunk_count_q       (u_cell.count_q),
    .info_wr_q           (u_link.info_wr_q),
    .info_rd_q           (u_link.info_rd_q),
    .lk_ptr_q            (u_link.lk_ptr_q),
    .end_wr_q            (u_link.end_wr_q),
    .end_rd_q            (u_link.end_rd_q),
    .ecrc_wr_q           (u_link.ecrc_wr_q),
    .ecrc_rd_q           (u_link.ecrc_rd_q),
    .open_q              (u_link.ct_open_q),
    .head_copy           ({u_link.head_cls_q, u_link.head_rcred_q, u_link.head_inj_q}),
    .entry_cls           (u_link.h[CS_IR_CLS_LSB+:CS_CLS_W]),
    .entry_rcred         (u_link.h[CS_IR_RCRED_LSB+:CS_IR_RCRED_W]),
    .entry_inj           (u_link.h[CS_IR_INJ_BIT])
);
