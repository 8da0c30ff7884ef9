module cs_ort_ord #(
    parameter integer ENTRIES = 256,
    parameter integer IDX_W   = 8,
    parameter integer NCOMMIT = 11,
    parameter integer KEY_W   = 26,
    parameter integer HDR_W   = 96
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // completion links of the two upstream ingresses
    input  wire [                1:0] ord_link_valid,
    input  wire [                1:0] ord_link_taken,
    input  wire [                1:0] ord_link_cpl,
    input  wire [        2*IDX_W-1:0] ord_link_idx,
    input  wire [        2*HDR_W-1:0] ord_link_hdr,
    // descriptors that closed bad, and commits of every egress
    input  wire [                1:0] ord_bad_valid,
    input  wire [        2*IDX_W-1:0] ord_bad_idx,
    input  wire [      2*NCOMMIT-1:0] ord_commit_valid,
    input  wire [2*NCOMMIT*IDX_W-1:0] ord_commit_idx,
    // keys of the upstream lookups in their compare stage
    input  wire [        2*KEY_W-1:0] ord_lk_key,
    output wire [                1:0] ord_lk_behind
);

  /* verilator lint_off UNUSEDPARAM */  // shared include files, most fields unused here
  `include "cs_params.vh"
  `include "cs_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  genvar g;
  genvar gd;

  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire [2*ENTRIES-1:0] ord_marks;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ing
      wire [HDR_W-1:0] hdr = ord_link_hdr[g*HDR_W+:HDR_W];
      wire [KEY_W-1:0] link_key = {
        hdr[64+CS_C2_RID_LSB+:CS_RID_W],
        hdr[CS_H0_T9_BIT],
        hdr[CS_H0_T8_BIT],
        hdr[64+CS_C2_TAG_LSB+:8]
      };
      reg [ENTRIES-1:0] mark_q;
      reg [KEY_W-1:0] key_q[0:ENTRIES-1];
      reg [ENTRIES-1:0] set_vec;
      reg [ENTRIES-1:0] clr_vec;
      wire [ENTRIES-1:0] key_eq;
      integer c;

      // set at the link, cleared when the descriptor leaves or closes bad
      always @* begin
        set_vec = {ENTRIES{1'b0}};
        clr_vec = {ENTRIES{1'b0}};
        if (ord_link_taken[g] && ord_link_cpl[g]) set_vec[ord_link_idx[g*IDX_W+:IDX_W]] = 1'b1;
        if (ord_bad_valid[g]) clr_vec[ord_bad_idx[g*IDX_W+:IDX_W]] = 1'b1;
        for (c = 0; c < NCOMMIT; c = c + 1) begin
          if (ord_commit_valid[g*NCOMMIT+c])
            clr_vec[ord_commit_idx[(g*NCOMMIT+c)*IDX_W+:IDX_W]] = 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) mark_q <= {ENTRIES{1'b0}};
        else mark_q <= (mark_q & ~clr_vec) | set_vec;
      end

      always @(posedge clk) begin
        if (ord_link_taken[g] && ord_link_cpl[g]) key_q[ord_link_idx[g*IDX_W+:IDX_W]] <= link_key;
      end

      assign ord_marks[g*ENTRIES+:ENTRIES] = mark_q;

      // the lookup of the other ingress compares against every mark
      for (gd = 0; gd < ENTRIES; gd = gd + 1) begin : g_cmp
        assign key_eq[gd] = mark_q[gd] && (key_q[gd] == ord_lk_key[(1-g)*KEY_W+:KEY_W]);
      end

      // A link waiting for the queues has already released its lock, so it
      // holds the other ingress back as a mark would.
      assign ord_lk_behind[1-g] = (|key_eq) ||
          (ord_link_valid[g] && ord_link_cpl[g] && link_key == ord_lk_key[(1-g)*KEY_W+:KEY_W]);
    end
  endgenerate

endmodule
