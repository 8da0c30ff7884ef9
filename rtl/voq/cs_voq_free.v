module cs_voq_free #(
    parameter integer ENTRIES  = 256,
    parameter integer NUM_FREE = 2
) (
    clk,
    rst_n,
    free_set,
    free_rd_en,
    free_rd_idx,
    free_rd_data,
    free_rd_dbe,
    free_drop_valid,
    free_drop_ready,
    free_drop_cells,
    free_drop_ncell,
    free_drop_cls,
    free_sb_valid,
    free_sb_cell,
    free_sb_cls,
    free_cred_valid,
    free_cred_cls,
    free_cred_data,
    free_ent_valid,
    free_ent_idx,
    free_overflow
);

  /* verilator lint_off UNUSEDPARAM */  // shared include files, not every field is used
  `include "cs_params.vh"
  `include "cs_desc.vh"
  `include "cs_voq.vh"

  input wire clk;
  input wire rst_n;
  input wire [ENTRIES-1:0] free_set;
  output wire free_rd_en;
  output wire [CS_DESC_IDX_W-1:0] free_rd_idx;
  /* verilator lint_off UNUSEDSIGNAL */  // spare bits of the free record
  input wire [CS_VF_DATA_W-1:0] free_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire free_rd_dbe;
  input wire free_drop_valid;
  output reg free_drop_ready;
  input wire [CS_D_CELLS_W-1:0] free_drop_cells;
  input wire [CS_D_NCELLS_W-1:0] free_drop_ncell;
  input wire [CS_CLS_W-1:0] free_drop_cls;
  output reg [NUM_FREE-1:0] free_sb_valid;
  output reg [NUM_FREE*CS_CELL_W-1:0] free_sb_cell;
  output reg [NUM_FREE*CS_CLS_W-1:0] free_sb_cls;
  output reg free_cred_valid;
  output reg [CS_CLS_W-1:0] free_cred_cls;
  output reg [CS_DCRED_W-1:0] free_cred_data;
  output reg free_ent_valid;
  output reg [CS_DESC_IDX_W-1:0] free_ent_idx;
  output wire free_overflow;

  localparam integer REC_NCELLS_LSB = CS_D_CELLS_W;
  localparam integer REC_CLS_LSB = REC_NCELLS_LSB + CS_D_NCELLS_W;
  localparam integer REC_DCRED_LSB = REC_CLS_LSB + CS_CLS_W;
  localparam integer REC_IDX_LSB = REC_DCRED_LSB + CS_DCRED_W;
  localparam integer REC_ENT_BIT = REC_IDX_LSB + CS_DESC_IDX_W;
  localparam integer REC_BAD_BIT = REC_ENT_BIT + 1;
  localparam integer REC_NOCRED_BIT = REC_BAD_BIT + 1;
  localparam integer REC_W = REC_NOCRED_BIT + 1;
  localparam integer DEPTH = 4;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;
  localparam integer ROOM_N = DEPTH - 1;
  localparam [CNT_W-1:0] ROOM = ROOM_N[CNT_W-1:0];
  localparam [CNT_W:0] DEPTH_CNT = DEPTH[CNT_W:0];
  localparam [CNT_W:0] ROOM_CNT = ROOM_N[CNT_W:0];
  localparam [CS_D_NCELLS_W-1:0] FREE_N = NUM_FREE[CS_D_NCELLS_W-1:0];

  // entries waiting for their free
  reg [ENTRIES-1:0] pend_q;
  reg inflight_q;
  reg [CS_DESC_IDX_W-1:0] inflight_idx_q;

  // records of entries read back, and drops
  reg [REC_W-1:0] rec_q[0:DEPTH-1];
  reg [PTR_W-1:0] rec_rd_q;
  reg [PTR_W-1:0] rec_wr_q;
  reg [CNT_W-1:0] rec_cnt_q;

  // emitting record
  reg [CS_D_CELLS_W-1:0] out_cells_q;
  reg [CS_D_NCELLS_W-1:0] out_left_q;
  reg [CS_CLS_W-1:0] out_cls_q;

  // entries whose index has bit k set
  function automatic [CS_DESC_IDX_W*ENTRIES-1:0] index_bit_masks;
    input integer unused;
    integer entry;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < CS_DESC_IDX_W; bit_index = bit_index + 1) begin
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
          index_bit_masks[bit_index*ENTRIES+entry] = entry[bit_index];
        end
      end
    end
  endfunction

  localparam [CS_DESC_IDX_W*ENTRIES-1:0] INDEX_BITS = index_bit_masks(0);

  wire [ENTRIES-1:0] pick = pend_q & (~pend_q + 1'b1);
  wire [CS_DESC_IDX_W-1:0] pick_idx;
  integer i;
  genvar k;

  generate
    for (k = 0; k < CS_DESC_IDX_W; k = k + 1) begin : g_index
      assign pick_idx[k] = |(pick & INDEX_BITS[k*ENTRIES+:ENTRIES]);
    end
  endgenerate

  // reads leave one place for a drop
  wire [CNT_W-1:0] in_use = rec_cnt_q + {{PTR_W{1'b0}}, inflight_q};
  wire read_pend = |pend_q;
  wire read_room = in_use < ROOM;
  wire issue = read_pend && read_room;
  assign free_rd_en  = issue;
  assign free_rd_idx = pick_idx;

  wire out_done = out_left_q <= FREE_N;
  wire load = rec_cnt_q != 0 && out_done;
  wire [REC_W-1:0] head = rec_q[rec_rd_q];

  wire [REC_W-1:0] read_rec = {
    free_rd_data[CS_VF_NOCRED_BIT],
    free_rd_dbe,
    1'b1,
    inflight_idx_q,
    free_rd_data[CS_VF_DCRED_LSB+:CS_DCRED_W],
    free_rd_data[CS_VF_CLS_LSB+:CS_CLS_W],
    free_rd_data[CS_VF_NCELLS_LSB+:CS_D_NCELLS_W],
    free_rd_data[CS_VF_CELLS_LSB+:CS_D_CELLS_W]
  };
  wire [REC_W-1:0] drop_rec = {
    1'b1,
    1'b0,
    1'b0,
    {CS_DESC_IDX_W{1'b0}},
    {CS_DCRED_W{1'b0}},
    free_drop_cls,
    free_drop_ncell,
    free_drop_cells
  };

  // drops and read records arriving together: the drop goes first
  wire drop_take = free_drop_valid && free_drop_ready;
  wire [1:0] pushes = {1'b0, drop_take} + {1'b0, inflight_q};
  wire [CNT_W:0] after_push = {1'b0, rec_cnt_q} + {{(CNT_W - 1) {1'b0}}, pushes};
  assign free_overflow = after_push > DEPTH_CNT;

  // A record of up to eight cells takes several cycles to emit, so a drop is
  // taken only when a place is sure to be left for it next cycle, counting a
  // read that may issue now. While entries wait, a drop also leaves one place
  // for their reads, so that a stream of drops cannot starve them.
  wire [CNT_W:0] cnt_next = after_push - {{CNT_W{1'b0}}, load};
  wire [CNT_W:0] next_in_use = cnt_next + {{CNT_W{1'b0}}, read_room};
  wire [CNT_W:0] drop_limit = read_pend ? ROOM_CNT : DEPTH_CNT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {ENTRIES{1'b0}};
      inflight_q <= 1'b0;
      inflight_idx_q <= {CS_DESC_IDX_W{1'b0}};
      rec_rd_q <= {PTR_W{1'b0}};
      rec_wr_q <= {PTR_W{1'b0}};
      rec_cnt_q <= {CNT_W{1'b0}};
      free_drop_ready <= 1'b0;
      out_left_q <= {CS_D_NCELLS_W{1'b0}};
      out_cells_q <= {CS_D_CELLS_W{1'b0}};
      out_cls_q <= {CS_CLS_W{1'b0}};
      free_cred_valid <= 1'b0;
      free_cred_cls <= {CS_CLS_W{1'b0}};
      free_cred_data <= {CS_DCRED_W{1'b0}};
      free_ent_valid <= 1'b0;
      free_ent_idx <= {CS_DESC_IDX_W{1'b0}};
    end else begin
      pend_q <= (pend_q & ~(issue ? pick : {ENTRIES{1'b0}})) | free_set;
      inflight_q <= issue;
      inflight_idx_q <= pick_idx;

      if (drop_take && inflight_q) begin
        rec_q[rec_wr_q] <= drop_rec;
        rec_q[rec_wr_q+1'b1] <= read_rec;
      end else if (drop_take) begin
        rec_q[rec_wr_q] <= drop_rec;
      end else if (inflight_q) begin
        rec_q[rec_wr_q] <= read_rec;
      end
      rec_wr_q <= rec_wr_q + pushes;
      rec_rd_q <= rec_rd_q + {{(PTR_W - 1) {1'b0}}, load};
      rec_cnt_q <= cnt_next[CNT_W-1:0];
      free_drop_ready <= next_in_use < drop_limit;

      // emit up to NUM_FREE cells a cycle
      free_cred_valid <= 1'b0;
      free_ent_valid <= 1'b0;
      if (load) begin
        out_cells_q <= head[REC_BAD_BIT] ? {CS_D_CELLS_W{1'b0}} : head[CS_D_CELLS_W-1:0];
        out_left_q <= head[REC_BAD_BIT] ? {CS_D_NCELLS_W{1'b0}} : head[REC_NCELLS_LSB+:CS_D_NCELLS_W];
        out_cls_q <= head[REC_CLS_LSB+:CS_CLS_W];
        free_cred_valid <= head[REC_ENT_BIT] && !head[REC_BAD_BIT] && !head[REC_NOCRED_BIT];
        free_cred_cls <= head[REC_CLS_LSB+:CS_CLS_W];
        free_cred_data <= head[REC_DCRED_LSB+:CS_DCRED_W];
        free_ent_valid <= head[REC_ENT_BIT];
        free_ent_idx <= head[REC_IDX_LSB+:CS_DESC_IDX_W];
      end else if (out_left_q != 0) begin
        out_cells_q <= out_cells_q >> (NUM_FREE * CS_CELL_W);
        out_left_q  <= out_done ? {CS_D_NCELLS_W{1'b0}} : out_left_q - FREE_N;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_sb_valid <= {NUM_FREE{1'b0}};
      free_sb_cell  <= {NUM_FREE * CS_CELL_W{1'b0}};
      free_sb_cls   <= {NUM_FREE * CS_CLS_W{1'b0}};
    end else begin
      for (i = 0; i < NUM_FREE; i = i + 1) begin
        free_sb_valid[i] <= out_left_q > i[CS_D_NCELLS_W-1:0];
        free_sb_cell[i*CS_CELL_W+:CS_CELL_W] <= out_cells_q[i*CS_CELL_W+:CS_CELL_W];
        free_sb_cls[i*CS_CLS_W+:CS_CLS_W] <= out_cls_q;
      end
    end
  end

endmodule
