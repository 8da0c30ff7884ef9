module cs_ing_park #(
    parameter integer SLOTS = 4,
    parameter integer SLOT_W = 2,
    parameter integer COUNT_W = 3,
    parameter integer DESC_W = 320,
    parameter integer RCRED_W = 9,
    parameter integer HDR_LSB = 0,
    parameter integer LK_W = 96,
    parameter integer KEY_W = 26,
    parameter integer NREUSE = 2
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // tail slot, loaded every cycle and kept by a put
    input  wire [      DESC_W-1:0] park_in_desc,
    input  wire [     RCRED_W-1:0] park_in_rcred,
    input  wire                    park_in_ecrc,
    input  wire                    park_in_path,
    input  wire                    park_in_kept,
    input  wire                    park_in_ended,
    // the link of the port is down, so every parked TLP outlives its link
    input  wire                    park_link_down,
    input  wire                    park_put,
    // a slot leaves, the younger ones move down
    input  wire                    park_take,
    input  wire [      SLOT_W-1:0] park_take_slot,
    // keys of new requests, whose older reads are no longer tracked
    input  wire [      NREUSE-1:0] park_reuse_valid,
    input  wire [NREUSE*KEY_W-1:0] park_reuse_key,
    output wire [     COUNT_W-1:0] park_count,
    // path of the read of each slot, valid below the count
    output wire [       SLOTS-1:0] park_path,
    output wire [       SLOTS-1:0] park_kept,
    output wire [       SLOTS-1:0] park_ended,
    // retry read
    input  wire [      SLOT_W-1:0] park_retry_slot,
    output wire [        LK_W-1:0] park_retry_hdr,
    // read of the slot that leaves
    output wire [      DESC_W-1:0] park_take_desc,
    output wire [     RCRED_W-1:0] park_take_rcred,
    output wire                    park_take_ecrc
);

  /* verilator lint_off UNUSEDPARAM */  // shared include files hold more names than one module uses
  `include "cs_params.vh"
  `include "cs_tlp.vh"
  `include "cs_ort.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg     [ DESC_W-1:0] desc_q  [0:SLOTS-1];
  reg     [RCRED_W-1:0] rcred_q [0:SLOTS-1];
  reg     [  SLOTS-1:0] ecrc_q;
  reg     [  SLOTS-1:0] path_q;
  reg     [  SLOTS-1:0] kept_q;
  reg     [  SLOTS-1:0] ended_q;
  reg     [COUNT_W-1:0] count_q;
  reg     [  SLOTS-1:0] reused;
  integer               j;
  integer               r;

  // slots whose key a new request uses
  always @(*) begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      reused[j] = 1'b0;
      for (r = 0; r < NREUSE; r = r + 1) begin
        if (park_reuse_valid[r] && cs_ort_cpl_key(
                desc_q[j][HDR_LSB+:LK_W]
            ) == park_reuse_key[r*KEY_W+:KEY_W])
          reused[j] = 1'b1;
      end
    end
  end

  // Slot 0 holds the oldest TLP. A take moves every younger slot down by
  // one, so the slots stay in park order without a list.
  always @(posedge clk) begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      if (park_take && j >= park_take_slot) begin
        if (j + 1 < SLOTS) begin
          desc_q[j]  <= desc_q[j+1];
          rcred_q[j] <= rcred_q[j+1];
          ecrc_q[j]  <= ecrc_q[j+1];
        end
      end else if (count_q == j[COUNT_W-1:0]) begin
        desc_q[j]  <= park_in_desc;
        rcred_q[j] <= park_in_rcred;
        ecrc_q[j]  <= park_in_ecrc;
      end
    end
  end

  // count, and the path, link and key state of each slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
      path_q  <= {SLOTS{1'b0}};
      kept_q  <= {SLOTS{1'b0}};
      ended_q <= {SLOTS{1'b0}};
    end else begin
      count_q <= count_q + {{COUNT_W - 1{1'b0}}, park_put} - {{COUNT_W - 1{1'b0}}, park_take};
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (park_take && j >= park_take_slot) begin
          if (j + 1 < SLOTS) begin
            path_q[j]  <= path_q[j+1];
            kept_q[j]  <= kept_q[j+1] || park_link_down;
            ended_q[j] <= ended_q[j+1] || reused[j+1];
          end
        end else if (count_q == j[COUNT_W-1:0]) begin
          path_q[j]  <= park_in_path;
          kept_q[j]  <= park_in_kept || park_link_down;
          ended_q[j] <= park_in_ended;
        end else begin
          if (park_link_down) kept_q[j] <= 1'b1;
          if (reused[j]) ended_q[j] <= 1'b1;
        end
      end
    end
  end

  assign park_count = count_q;
  assign park_path = path_q;
  assign park_kept = kept_q;
  assign park_ended = ended_q;
  assign park_retry_hdr = desc_q[park_retry_slot][HDR_LSB+:LK_W];
  assign park_take_desc = desc_q[park_take_slot];
  assign park_take_rcred = rcred_q[park_take_slot];
  assign park_take_ecrc = ecrc_q[park_take_slot];

endmodule
