module tb_voq_order;

  `include "cs_desc.vh"
  `include "cs_voq.vh"

  localparam integer NUM_SLOTS = 8;
  localparam integer ENTRIES = 256;
  localparam integer NT = NUM_SLOTS + 2;
  localparam integer NE = NUM_SLOTS + 3;
  localparam integer CYCLES = 50000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic voq_ing_link_ready;
  logic [7:0] voq_ing_link_idx;
  logic ing_voq_link_valid;
  logic [CS_DESC_DATA_W-1:0] ing_voq_link_desc;
  logic xb_voq_req_valid;
  logic [3:0] xb_voq_req_tgt;
  logic [1:0] xb_voq_req_cls;
  logic [NT*3-1:0] voq_xb_cand;
  logic voq_xb_ans_valid;
  logic voq_xb_ans_acc;
  logic [7:0] voq_xb_ans_idx;
  logic [NE-1:0] xb_voq_commit_valid;
  logic [NE*8-1:0] xb_voq_commit_idx;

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
      .ing_voq_close_valid (1'b0),
      .ing_voq_close_idx   ('0),
      .ing_voq_close_cells ('0),
      .ing_voq_close_ncell ('0),
      .ing_voq_close_bad   (1'b0),
      .ing_voq_close_digest('0),
      .ing_voq_drop_valid  (1'b0),
      .voq_ing_drop_ready  (),
      .ing_voq_drop_cells  ('0),
      .ing_voq_drop_ncell  ('0),
      .ing_voq_drop_cls    ('0),
      .voq_xb_cand         (voq_xb_cand),
      .voq_xb_cand_dcred   (),
      .xb_voq_req_valid    (xb_voq_req_valid),
      .xb_voq_req_tgt      (xb_voq_req_tgt),
      .xb_voq_req_cls      (xb_voq_req_cls),
      .voq_xb_ans_valid    (voq_xb_ans_valid),
      .voq_xb_ans_acc      (voq_xb_ans_acc),
      .voq_xb_ans_desc     (),
      .voq_xb_ans_idx      (voq_xb_ans_idx),
      .voq_xb_ans_uncorr   (),
      .voq_xb_bc_offer     (),
      .xb_voq_bc_req       ('0),
      .voq_xb_bc_acc       (),
      .voq_xb_bc_idx       (),
      .voq_xb_bc_desc      (),
      .xb_voq_commit_valid (xb_voq_commit_valid),
      .xb_voq_commit_idx   (xb_voq_commit_idx),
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

  always #5 clk = ~clk;

  // entries issued and not committed
  logic [7:0] issued[$];
  logic [3:0] target_of[ENTRIES];
  int links;
  int answers;
  int accepted;

  always @(posedge clk) begin
    if (rst_n && ing_voq_link_valid && voq_ing_link_ready) begin
      target_of[voq_ing_link_idx] = ing_voq_link_desc[CS_D_TGT_LSB+:4];
      links++;
    end
    if (rst_n && voq_xb_ans_valid) begin
      answers++;
      if (voq_xb_ans_acc) begin
        issued.push_back(voq_xb_ans_idx);
        accepted++;
      end
    end
  end

  initial begin
    ing_voq_link_valid = 1'b0;
    ing_voq_link_desc = '0;
    xb_voq_req_valid = 1'b0;
    xb_voq_req_tgt = '0;
    xb_voq_req_cls = '0;
    xb_voq_commit_valid = '0;
    xb_voq_commit_idx = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // ingress: whole unicast TLPs with random ordering attributes, so
      // no close follows
      ing_voq_link_valid = $urandom % 3 == 0;
      for (int w = 0; w < CS_DESC_DATA_W / 32; w++) ing_voq_link_desc[32*w+:32] = $urandom;
      ing_voq_link_desc[CS_D_TGT_LSB+:4] = 4'($urandom % NT);
      ing_voq_link_desc[CS_D_CLS_LSB+:2] = 2'($urandom % 3);
      ing_voq_link_desc[CS_D_INLINE_BIT] = $urandom % 2;
      ing_voq_link_desc[CS_D_NCELLS_LSB+:4] = 4'(1 + $urandom % 8);
      ing_voq_link_desc[CS_D_CT_BIT] = 1'b0;
      ing_voq_link_desc[CS_VH_RO_BIT] = $urandom % 4 == 0;
      ing_voq_link_desc[CS_VH_IDO_BIT] = $urandom % 4 == 0;
      ing_voq_link_desc[CS_VH_ID_LSB+:16] = 16'($urandom % 4);

      // crossbar: requests of random offered queues, commits in issue order on the lane
      // of the egress that serves the target
      xb_voq_req_tgt = 4'($urandom % NT);
      xb_voq_req_cls = 2'($urandom % 3);
      xb_voq_req_valid = voq_xb_cand[3*xb_voq_req_tgt+xb_voq_req_cls] && $urandom % 2 == 0;
      xb_voq_commit_valid = '0;
      if (issued.size() > 0 && $urandom % 2 == 0) begin
        int lane;
        lane = target_of[issued[0]] == 0 ? $urandom % 2 : target_of[issued[0]] + 1;
        xb_voq_commit_valid[lane] = 1'b1;
        xb_voq_commit_idx[8*lane+:8] = issued.pop_front();
      end
    end
    $display("tb_voq_order: %0d links, %0d answers, %0d issued", links, answers, accepted);
    $finish;
  end

endmodule
