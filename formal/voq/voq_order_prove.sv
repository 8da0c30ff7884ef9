module voq_order_prove (
    input logic         clk,
    input logic         rst_n,
    input logic         ing_voq_link_valid,
    input logic [319:0] ing_voq_link_desc,
    input logic         ing_voq_close_valid,
    input logic [  7:0] ing_voq_close_idx,
    input logic [ 95:0] ing_voq_close_cells,
    input logic [  3:0] ing_voq_close_ncell,
    input logic         ing_voq_close_bad,
    input logic [ 31:0] ing_voq_close_digest,
    input logic         xb_voq_req_valid,
    input logic [  3:0] xb_voq_req_tgt,
    input logic [  1:0] xb_voq_req_cls
);

  `include "cs_desc.vh"

  localparam integer NUM_SLOTS = 1;
  localparam integer ENTRIES = 8;
  localparam integer NT = NUM_SLOTS + 2;
  localparam integer NE = NUM_SLOTS + 3;

  logic       voq_ing_link_ready;
  logic [7:0] voq_ing_link_idx;

  cs_voq #(
      .NUM_SLOTS(NUM_SLOTS),
      .ENTRIES  (ENTRIES)
  ) u_voq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .voq_ing_link_ready  (voq_ing_link_ready),
      .voq_ing_link_idx    (voq_ing_link_idx),
      .ing_voq_link_valid  (ing_voq_link_valid),
      .ing_voq_link_desc   (ing_voq_link_desc),
      .ing_voq_link_tmask  ('0),
      .ing_voq_close_valid (ing_voq_close_valid),
      .ing_voq_close_idx   (ing_voq_close_idx),
      .ing_voq_close_cells (ing_voq_close_cells),
      .ing_voq_close_ncell (ing_voq_close_ncell),
      .ing_voq_close_bad   (ing_voq_close_bad),
      .ing_voq_close_digest(ing_voq_close_digest),
      .ing_voq_drop_valid  (1'b0),
      .voq_ing_drop_ready  (),
      .ing_voq_drop_cells  ('0),
      .ing_voq_drop_ncell  ('0),
      .ing_voq_drop_cls    ('0),
      .voq_xb_cand         (),
      .voq_xb_cand_dcred   (),
      .xb_voq_req_valid    (xb_voq_req_valid),
      .xb_voq_req_tgt      (xb_voq_req_tgt),
      .xb_voq_req_cls      (xb_voq_req_cls),
      .voq_xb_ans_valid    (),
      .voq_xb_ans_acc      (),
      .voq_xb_ans_desc     (),
      .voq_xb_ans_idx      (),
      .voq_xb_ans_uncorr   (),
      .voq_xb_bc_offer     (),
      .xb_voq_bc_req       ('0),
      .voq_xb_bc_acc       (),
      .voq_xb_bc_idx       (),
      .voq_xb_bc_desc      (),
      .xb_voq_commit_valid ('0),
      .xb_voq_commit_idx   ('0),
      .xb_voq_commit_drop  ('0),
      .xb_voq_rb_valid     ('0),
      .xb_voq_rb_cls       ('0),
      .xb_voq_rb_idx       ('0),
      .voq_sb_free_valid   (),
      .voq_sb_free_cell    (),
      .voq_sb_free_cls     (),
      .voq_cred_ret_valid  (),
      .voq_cred_ret_cls    (),
      .voq_cred_ret_data   (),
      .voq_err_evt         ()
  );

  // reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // entries linked and not yet closed
  logic [ENTRIES-1:0] open_q;
  wire in_link = ing_voq_link_valid && voq_ing_link_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= '0;
    else begin
      if (ing_voq_close_valid) open_q[ing_voq_close_idx[2:0]] <= 1'b0;
      if (in_link) open_q[voq_ing_link_idx[2:0]] <= 1'b1;
    end
  end

  // the ingress links unicast TLPs to a real target and class and closes
  // each linked entry once; the crossbar asks a real queue
  always_comb begin
    if (ing_voq_link_valid) begin
      assume (ing_voq_link_desc[CS_D_TGT_LSB+:4] < NT);
      assume (ing_voq_link_desc[CS_D_CLS_LSB+:2] < 3);
    end
    if (ing_voq_close_valid) begin
      assume (ing_voq_close_idx < ENTRIES);
      assume (open_q[ing_voq_close_idx[2:0]] || (in_link && voq_ing_link_idx == ing_voq_close_idx));
    end
    if (xb_voq_req_valid) begin
      assume (xb_voq_req_tgt < NT);
      assume (xb_voq_req_cls < 3);
    end
  end

  // a non-posted request or completion is not issued past an older posted
  // request of its target unless RO or IDO lets it (a_issue_order_rule)
  wire [4:0] posted_queue = {xb_voq_req_tgt, 1'b0} + {1'b0, xb_voq_req_tgt};
  wire [4:0] own_queue = posted_queue + {3'd0, xb_voq_req_cls};
  wire [7:0] own = u_voq.q_issue_q[own_queue];
  wire [7:0] posted = u_voq.q_issue_q[posted_queue];
  wire [11:0] gap = u_voq.ent_stamp[own[2:0]] - u_voq.ent_stamp[posted[2:0]];
  wire posted_older = u_voq.q_open_q[posted_queue] && gap != 0 && gap < 12'd2048;
  wire ro_pass = xb_voq_req_cls == 2'd2 && u_voq.ent_ro_q[own[2:0]];
  wire ido_pass = u_voq.ent_ido_q[own[2:0]] && u_voq.ent_ido_ok_q[own[2:0]] && !u_voq.rb_mixed_q[xb_voq_req_tgt];
  wire np_issue = u_voq.req_ok && xb_voq_req_cls != 2'd0;

  always_comb begin
    if (rst_n && np_issue) assert (!posted_older || ro_pass || ido_pass);
  end

endmodule
