module cs_ing_link #(
    parameter integer NUM_SLOTS = 8,
    parameter integer PORT = 2
) (
    clk,
    rst_n,
    rec_valid_p3,
    rec_p3,
    end_valid_p2,
    end_rec_p2,
    ecrc_valid_p4,
    ecrc_err_p4,
    crec_valid,
    crec_cells,
    crec_ncells,
    coll_active,
    coll_stamp,
    coll_valid,
    coll_cells,
    tlp_pop,
    cfg_ct_en,
    ing_discard,
    voq_ing_link_ready,
    voq_ing_link_idx,
    ing_voq_link_valid,
    ing_voq_link_desc,
    ing_voq_link_tmask,
    ing_voq_close_valid,
    ing_voq_close_idx,
    ing_voq_close_cells,
    ing_voq_close_ncell,
    ing_voq_close_bad,
    ing_voq_close_digest,
    ing_voq_drop_valid,
    voq_ing_drop_ready,
    ing_voq_drop_cells,
    ing_voq_drop_ncell,
    ing_voq_drop_cls,
    ing_ct,
    ing_ort_lk_valid,
    ing_ort_lk_hdr,
    ing_ort_lk_tbl,
    ing_ort_lk_upalso,
    ing_ort_lk_retry,
    ing_ort_lk_final,
    ing_ort_park_room,
    ort_ing_lk_done,
    ort_ing_lk_hit,
    ort_ing_lk_wait,
    ort_ing_lk_park,
    ort_ing_lk_path,
    ort_ing_lk_moved,
    ort_ing_lk_tbl,
    ort_ing_lk_idx,
    ort_ing_lk_last,
    ort_ing_cl_void,
    ort_ing_reuse_valid,
    ort_ing_reuse_key,
    ing_ort_cl_valid,
    ing_ort_cl_tbl,
    ing_ort_cl_idx,
    ing_ort_cl_good,
    ing_ort_ln_valid,
    park_discard,
    park_hold,
    cred_ing_lim_valid,
    cred_ing_lim_hdr,
    cred_ing_lim_data,
    cred_ing_inf_hdr,
    cred_ing_inf_data,
    cred_ing_rx_clr,
    ing_cred_rx_valid,
    ing_cred_rx_cls,
    ing_cred_rx_data,
    ing_cred_ret_valid,
    ing_cred_ret_cls,
    ing_cred_ret_data,
    ing_cred_ret_held,
    ing_err_evt,
    ing_err_hlog_valid,
    ing_err_hlog,
    ing_err_msg_valid,
    ing_err_msg_code,
    ing_err_msg_fn,
    ing_err_msg_fwd
);

  /* verilator lint_off UNUSEDPARAM */  // shared include files hold more names than one module uses
  `include "cs_params.vh"
  `include "cs_tlp.vh"
  `include "cs_desc.vh"
  `include "cs_err.vh"
  `include "cs_ing.vh"
  `include "cs_ort.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NT = NUM_SLOTS + 2;
  localparam integer TBL_W = CS_ING_TBL_W;
  localparam integer IDX_W = CS_ORT_UP_IDX_W;
  localparam integer CELLS_W = CS_D_CELLS_W;
  localparam integer NCELLS_W = CS_D_NCELLS_W;

  input wire clk;
  input wire rst_n;

  input wire rec_valid_p3;
  input wire [CS_IR_W-1:0] rec_p3;
  input wire end_valid_p2;
  input wire [CS_ER_W-1:0] end_rec_p2;
  input wire ecrc_valid_p4;
  input wire ecrc_err_p4;
  input wire crec_valid;
  input wire [CELLS_W-1:0] crec_cells;
  input wire [NCELLS_W-1:0] crec_ncells;
  input wire coll_active;
  input wire [CS_STAMP_W-1:0] coll_stamp;
  input wire [CS_CELLS_PER_TLP-1:0] coll_valid;
  input wire [CELLS_W-1:0] coll_cells;
  output wire tlp_pop;

  input wire cfg_ct_en;
  input wire ing_discard;

  input wire voq_ing_link_ready;
  input wire [CS_DESC_IDX_W-1:0] voq_ing_link_idx;
  output wire ing_voq_link_valid;
  output wire [CS_DESC_DATA_W-1:0] ing_voq_link_desc;
  output wire [NT-1:0] ing_voq_link_tmask;
  output wire ing_voq_close_valid;
  output wire [CS_DESC_IDX_W-1:0] ing_voq_close_idx;
  output wire [CELLS_W-1:0] ing_voq_close_cells;
  output wire [NCELLS_W-1:0] ing_voq_close_ncell;
  output wire ing_voq_close_bad;
  output wire [CS_D_DIGEST_W-1:0] ing_voq_close_digest;
  output wire ing_voq_drop_valid;
  input wire voq_ing_drop_ready;
  output wire [CELLS_W-1:0] ing_voq_drop_cells;
  output wire [NCELLS_W-1:0] ing_voq_drop_ncell;
  output wire [CS_CLS_W-1:0] ing_voq_drop_cls;
  output wire [CS_CT_W-1:0] ing_ct;

  output reg ing_ort_lk_valid;
  output reg [CS_ING_CPL_HDR_W-1:0] ing_ort_lk_hdr;
  output reg [TBL_W-1:0] ing_ort_lk_tbl;
  output reg ing_ort_lk_upalso;
  output reg ing_ort_lk_retry;
  output reg ing_ort_lk_final;
  output reg ing_ort_park_room;
  input wire ort_ing_lk_done;
  input wire ort_ing_lk_hit;
  input wire ort_ing_lk_wait;
  input wire ort_ing_lk_park;
  input wire ort_ing_lk_path;
  input wire ort_ing_lk_moved;
  input wire [TBL_W-1:0] ort_ing_lk_tbl;
  input wire [IDX_W-1:0] ort_ing_lk_idx;
  /* verilator lint_off UNUSEDSIGNAL */  // the tracker marks a byte count mismatch stale itself
  input wire ort_ing_lk_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ort_ing_cl_void;
  input wire [CS_NUM_UP-1:0] ort_ing_reuse_valid;
  input wire [CS_NUM_UP*CS_KEY_W-1:0] ort_ing_reuse_key;
  output wire ing_ort_cl_valid;
  output wire [TBL_W-1:0] ing_ort_cl_tbl;
  output wire [IDX_W-1:0] ing_ort_cl_idx;
  output wire ing_ort_cl_good;
  output wire ing_ort_ln_valid;
  input wire [CS_NUM_UP-1:0] park_discard;
  output wire [CS_NUM_UP-1:0] park_hold;

  input wire cred_ing_lim_valid;
  input wire [CS_NUM_CLS*CS_FC_HDR_W-1:0] cred_ing_lim_hdr;
  input wire [CS_NUM_CLS*CS_FC_DATA_W-1:0] cred_ing_lim_data;
  input wire [CS_NUM_CLS-1:0] cred_ing_inf_hdr;
  input wire [CS_NUM_CLS-1:0] cred_ing_inf_data;
  input wire cred_ing_rx_clr;
  output reg ing_cred_rx_valid;
  output reg [CS_CLS_W-1:0] ing_cred_rx_cls;
  output reg [CS_DCRED_W-1:0] ing_cred_rx_data;
  output reg ing_cred_ret_valid;
  output reg [CS_CLS_W-1:0] ing_cred_ret_cls;
  output reg [CS_FC_DATA_W-1:0] ing_cred_ret_data;
  output reg ing_cred_ret_held;

  output reg [CS_EVT_W-1:0] ing_err_evt;
  output reg ing_err_hlog_valid;
  output reg [CS_HDR_BITS-1:0] ing_err_hlog;
  output reg ing_err_msg_valid;
  output reg [CS_ING_MSG_CODE_W-1:0] ing_err_msg_code;
  output reg [CS_IR_MSGFN_W-1:0] ing_err_msg_fn;
  output reg ing_err_msg_fwd;

  localparam integer DEPTH = CS_ING_TLP_DEPTH;
  localparam integer PW = CS_ING_TLP_PTR_W;
  localparam [0:0] IS_UP = (PORT < CS_PORT_DS0);
  localparam [0:0] IS_DS = (PORT >= CS_PORT_DS0 && PORT < CS_PORT_DS0 + NUM_SLOTS);
  localparam integer SLOT = IS_DS ? PORT - CS_PORT_DS0 : 0;
  localparam integer TGT_OWN_NUM = IS_DS ? 1 + SLOT : (IS_UP ? CS_TGT_UP : NUM_SLOTS + 1);
  localparam [3:0] TGT_OWN = TGT_OWN_NUM[3:0];
  localparam integer LK_STAGES = CS_ORT_LK_LAT + 1;
  localparam integer PARK_SLOT_W = CS_ING_PARK_SLOT_W;
  localparam integer PARK_CNT_W = CS_ING_PARK_CNT_W;
  localparam integer HITS_W = CS_ING_PARK_HITS_W;

  // verdicts
  localparam [2:0] V_FORWARD = 3'd0;
  localparam [2:0] V_RESPOND = 3'd1;
  localparam [2:0] V_DROP = 3'd2;
  localparam [2:0] V_SILENT = 3'd3;
  localparam [2:0] V_OVERFLOW = 3'd4;
  localparam [2:0] V_PARK = 3'd5;

  // tlp, end and cell fifos
  reg [CS_IR_W-1:0] info_mem[0:DEPTH-1];
  reg info_lk_done[0:DEPTH-1];
  reg info_lk_hit[0:DEPTH-1];
  reg info_lk_park[0:DEPTH-1];
  /* verilator lint_off UNUSEDSIGNAL */  // only an upstream ingress parks
  reg info_lk_path[0:DEPTH-1];
  reg info_lk_moved[0:DEPTH-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TBL_W-1:0] info_lk_tbl[0:DEPTH-1];
  reg [IDX_W-1:0] info_lk_idx[0:DEPTH-1];
  // later parts waiting for a park slot, entries of a dead link and given
  // up, and entries whose key a new request uses
  reg [DEPTH-1:0] xw_q;
  reg [DEPTH-1:0] dead_q;
  reg [DEPTH-1:0] lost_q;
  reg [DEPTH-1:0] reuse_q;
  reg [DEPTH-1:0] entry_live;
  reg [DEPTH-1:0] entry_ok;
  reg [DEPTH-1:0] entry_kept;
  reg [DEPTH-1:0] entry_reused;
  reg [CS_NUM_UP-1:0] queue_hold;
  reg [CS_ER_W-1:0] end_mem[0:DEPTH-1];
  reg [DEPTH-1:0] ecrc_mem;
  reg [CELLS_W-1:0] cells_mem[0:DEPTH-1];
  reg [NCELLS_W-1:0] cells_n_mem[0:DEPTH-1];
  reg [PW:0] info_wr_q;
  reg [PW:0] info_rd_q;
  reg [PW:0] lk_ptr_q;
  reg [PW:0] end_wr_q;
  reg [PW:0] end_rd_q;
  reg [PW:0] ecrc_wr_q;
  reg [PW:0] ecrc_rd_q;
  reg [PW:0] cells_wr_q;
  reg [PW:0] cells_rd_q;

  reg open_q;
  reg ct_open_q;
  reg [CS_DESC_IDX_W-1:0] open_idx_q;
  reg [NCELLS_W-1:0] pub_count_q;
  reg [CS_CELL_W-1:0] pub_cell_q;
  reg release_q;
  reg [TBL_W-1:0] release_tbl_q;
  reg [IDX_W-1:0] release_idx_q;
  reg [LK_STAGES-1:0] lk_pipe_valid_q;
  reg [LK_STAGES-1:0] lk_pipe_discard_q;
  reg [LK_STAGES-1:0] lk_pipe_retry_q;
  reg [PW:0] lk_pipe_entry_q[0:LK_STAGES-1];
  reg [CS_FC_HDR_W-1:0] rx_hdr_q[0:CS_NUM_CLS-1];
  reg [CS_FC_DATA_W-1:0] rx_data_q[0:CS_NUM_CLS-1];
  reg [CS_CLS_W-1:0] head_cls_q;
  reg [CS_IR_RCRED_W-1:0] head_rcred_q;
  reg head_inj_q;

  // output stage: link, close, drop and tracker close
  reg link_valid_q;
  reg link_ct_q;
  reg [CS_DESC_DATA_W-1:0] link_desc_q;
  reg [NT-1:0] link_tmask_q;
  reg close_valid_q;
  reg close_bad_q;
  reg [CS_D_DIGEST_W-1:0] close_digest_q;
  reg drop_valid_q;
  reg drop_void_q;
  reg [CS_CLS_W-1:0] drop_cls_q;
  reg [CELLS_W-1:0] out_cells_q;
  reg [NCELLS_W-1:0] out_ncell_q;
  reg cl_valid_q;
  reg cl_release_q;
  reg cl_good_q;
  reg [TBL_W-1:0] cl_tbl_q;
  reg [IDX_W-1:0] cl_idx_q;
  reg fin_hit_q;

  // events and credits of the output stage
  reg fin_q;
  reg [CS_EVT_W-1:0] evt_q;
  reg evt_ecrc_q;
  reg evt_inj_q;
  reg [CS_HDR_BITS-1:0] hlog_q;
  reg msg_q;
  reg [CS_IR_MSGFN_W-1:0] msg_fn_q;
  reg msg_fwd_q;
  reg keep_q;
  reg ret_q;
  reg ret_held_q;
  reg op_link_q;
  reg [CS_CLS_W-1:0] cred_cls_q;
  reg [CS_DCRED_W-1:0] cred_data_q;
  reg [CS_IR_RCRED_W-1:0] cred_ret_q;

  // park slots of an upstream ingress
  wire [PARK_CNT_W-1:0] park_count;
  wire [CS_ING_CPL_HDR_W-1:0] park_retry_hdr;
  wire [CS_DESC_DATA_W-1:0] park_take_desc;
  wire [CS_IR_RCRED_W-1:0] park_take_rcred;
  wire park_take_ecrc;
  wire [CS_ING_PARK-1:0] park_path;
  wire [CS_ING_PARK-1:0] park_kept;
  wire [CS_ING_PARK-1:0] park_ended;
  reg [PARK_CNT_W-1:0] park_owed_q;
  reg [HITS_W-1:0] open_hits_q;
  reg retry_busy_q;
  reg [PARK_SLOT_W-1:0] retry_slot_q;
  reg [PARK_SLOT_W-1:0] retry_ptr_q;
  reg waited_q;
  reg op_pend_q;
  reg op_hit_q;
  reg op_quiet_q;
  reg [IDX_W-1:0] op_idx_q;

  // head of the queues
  wire [PW-1:0] rd = info_rd_q[PW-1:0];
  wire head_valid = info_rd_q != info_wr_q;
  wire [CS_IR_W-1:0] h = info_mem[rd];
  wire end_valid = end_rd_q != end_wr_q;
  wire [CS_ER_W-1:0] e = end_mem[end_rd_q[PW-1:0]];
  wire ecrc_valid = ecrc_rd_q != ecrc_wr_q;
  wire ecrc_check = e[CS_ER_ECHK_BIT];
  wire cells_valid = cells_rd_q != cells_wr_q;
  wire [CELLS_W-1:0] head_cells = cells_mem[cells_rd_q[PW-1:0]];
  wire [NCELLS_W-1:0] head_ncells_written = cells_n_mem[cells_rd_q[PW-1:0]];

  wire [CS_HDR_BITS-1:0] h_hdr = h[CS_IR_HDR_LSB+:CS_HDR_BITS];
  wire [2:0] h_act = h[CS_IR_ACT_LSB+:3];
  wire [CS_CLS_W-1:0] h_cls = head_cls_q;
  wire [NCELLS_W-1:0] h_ncells = h[CS_IR_NCELLS_LSB+:NCELLS_W];
  wire [CS_DCRED_W-1:0] h_dcred = h[CS_IR_DCRED_LSB+:CS_DCRED_W];
  wire h_inj = head_inj_q;
  wire h_lk = h[CS_IR_LK_BIT];
  wire h_hit = info_lk_hit[rd];
  wire h_park = h_lk && info_lk_park[rd];
  wire lk_ready = !h_lk || info_lk_done[rd];
  wire cells_ok = (h_ncells == 4'd0) || cells_valid;
  wire ecrc_ok = !ecrc_check || ecrc_valid;
  wire complete = end_valid && cells_ok && ecrc_ok;

  // Receiver overflow against the advertised limits. The room left per class
  // (limit less received) is kept in registers, so the head needs one
  // subtraction. The limits in it are one cycle old, which is safe because a
  // limit only grows and the partner learns of it many cycles later.
  wire [CS_FC_HDR_W-1:0] rx_hdr_new = rx_hdr_q[h_cls] + 1'b1;
  wire [CS_IR_RCRED_W-1:0] h_rcred = head_rcred_q;
  wire [CS_FC_DATA_W-1:0] h_rcred_ext = {{(CS_FC_DATA_W - CS_IR_RCRED_W) {1'b0}}, h_rcred};
  wire [CS_FC_DATA_W-1:0] rx_data_new = rx_data_q[h_cls] + h_rcred_ext;
  wire [CS_NUM_CLS*CS_FC_HDR_W-1:0] hdr_left;
  wire [CS_NUM_CLS*CS_FC_DATA_W-1:0] data_left;
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign of the modular difference matters
  wire [CS_FC_HDR_W-1:0] hdr_room = hdr_left[h_cls*CS_FC_HDR_W+:CS_FC_HDR_W];
  wire [CS_FC_DATA_W-1:0] data_room = data_left[h_cls*CS_FC_DATA_W+:CS_FC_DATA_W] - h_rcred_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  reg lim_valid_q;
  wire overflow = (IS_UP != 0 || IS_DS != 0) && cred_ing_lim_valid && lim_valid_q && !h_inj
                && ((!cred_ing_inf_hdr[h_cls] && hdr_room[CS_FC_HDR_W-1])
                    || (!cred_ing_inf_data[h_cls] && h_rcred != {CS_IR_RCRED_W{1'b0}}
                        && data_room[CS_FC_DATA_W-1]));

  // verdict of the head once its end is known
  wire malformed = (h_act == CS_ACT_MALF) || e[CS_ER_LENERR_BIT];
  wire ecrc_err = ecrc_check && ecrc_valid && ecrc_mem[ecrc_rd_q[PW-1:0]];
  // A hit whose hold an earlier bad part voided is stale as well. The void is
  // applied in the output stage, where the tracker shows it for this close.
  wire stale = (h_act == CS_ACT_FWD) && h_lk && !h_hit && !info_lk_park[rd];
  // TLPs left in a dead upstream port when the failover stopped waiting for
  // it are dropped, so that no completion leaves after the tracker walk,
  // unless the tracker placed their reads on the other path
  wire h_dead = dead_q[rd] || ing_discard;
  wire h_keep = IS_UP && h_lk && info_lk_done[rd] && (h_hit || info_lk_park[rd]) && !lost_q[rd] &&
      entry_ok[rd];
  wire discard = h_dead && !h_inj && !h_keep;
  reg [2:0] verdict;
  always @(*) begin
    if (e[CS_ER_BAD_BIT] || discard) verdict = V_SILENT;
    else if (overflow) verdict = V_OVERFLOW;
    else if (malformed) verdict = V_DROP;
    else if (ecrc_err && (h_act != CS_ACT_FWD || h[CS_IR_MGMT_BIT] || h[CS_IR_ERRMSG_BIT]))
      verdict = V_DROP;
    else if (stale) verdict = V_DROP;
    else if (h_park && h_act == CS_ACT_FWD) verdict = V_PARK;
    else if (h_act == CS_ACT_FWD) verdict = V_FORWARD;
    else if (h_act == CS_ACT_CPL_UR || h_act == CS_ACT_CPL_CA || h_act == CS_ACT_CPL_ABORT)
      verdict = V_RESPOND;
    else verdict = V_DROP;
  end

  // head decision, held while the output stage holds a link the queues refuse
  wire stall = link_valid_q && !voq_ing_link_ready;

  // A drop the queues cannot take yet keeps the cells of the output stage, so
  // no TLP leaves the head meanwhile. A close that may still turn into a drop
  // by a void holds the head for that cycle too.
  wire drop_hold = (drop_valid_q || drop_void_q) && !voq_ing_drop_ready;
  wire ort_free = !release_q;
  wire need_ort_close = h_lk && h_hit;
  wire needs_entry = (verdict == V_FORWARD) || (verdict == V_RESPOND);
  wire finish_closed = head_valid && !open_q && lk_ready && complete && (!stall || discard)
                     && (!need_ort_close || ort_free) && !drop_hold && !op_pend_q;
  wire finish_open = head_valid && ct_open_q && complete && (!need_ort_close || ort_free)
                   && (pub_count_q == head_ncells_written) && !drop_hold;
  // The tracker shows the void of this hit only while no close is on its way
  // to it, so a cut-through link of a hit waits for that.
  wire ct_void = h_lk && (cl_valid_q || ort_ing_cl_void);
  wire ct_link = head_valid && !open_q && lk_ready && !complete && cfg_ct_en
               && (h_act == CS_ACT_FWD) && (h_ncells != {NCELLS_W{1'b0}}) && !stale && !h_park && !ct_void
               && (!end_valid || verdict == V_FORWARD) && !stall && !discard && !op_pend_q;
  wire finish = finish_closed || finish_open;
  wire park_put = finish_closed && (verdict == V_PARK);
  wire link_new = ct_link || (finish_closed && needs_entry);
  wire fin_hit = finish && need_ort_close && (verdict == V_FORWARD);
  assign tlp_pop = finish;

  // Parked TLPs by the path of their reads. A TLP of the port's own path
  // belongs to the port's failover run. One of the other path
  // whose link has gone down since it was received belongs to the run of
  // that path instead, which waits for it and whose discard drops it, so it
  // never leaves after that path's walk has re-issued its read.
  localparam [0:0] OWN_PATH = (PORT == 1);
  reg [CS_ING_PARK-1:0] park_valid;
  reg [CS_ING_PARK-1:0] park_run;
  reg [CS_ING_PARK-1:0] drop_mask;
  reg [PARK_SLOT_W-1:0] drop_sel;
  integer j;
  always @(*) begin
    drop_sel = {PARK_SLOT_W{1'b0}};
    for (j = 0; j < CS_ING_PARK; j = j + 1) begin
      park_valid[j] = j < park_count;
      park_run[j]   = park_valid[j] && ((park_path[j] == OWN_PATH) || park_kept[j]);
      drop_mask[j]  = park_run[j] && park_discard[park_path[j]];
    end
    for (j = CS_ING_PARK - 1; j >= 0; j = j - 1) begin
      if (drop_mask[j]) drop_sel = j[PARK_SLOT_W-1:0];
    end
  end
  wire drop_any = |drop_mask;

  // Entries of the TLP queue that outlive the port's link. Every entry is
  // marked dead while the failover engine discards the port. A dead entry
  // whose answer placed its read on the other path, with no copy owed, is
  // kept as long as that path is not discarded: a later part that waits for
  // a park slot, has a park answer or has hit. It belongs to the run of that
  // path like a kept parked TLP. Any other answer of a dead entry loses it
  // for good, so that a later return of the path cannot revive it.
  wire [PW:0] queued = info_wr_q - info_rd_q;
  reg [PW-1:0] offset;
  integer n;
  integer u;
  always @(*) begin
    queue_hold = {CS_NUM_UP{1'b0}};
    for (n = 0; n < DEPTH; n = n + 1) begin
      offset = n[PW-1:0] - rd;
      entry_live[n] = {1'b0, offset} < queued;
      entry_ok[n] = (info_lk_path[n] != OWN_PATH) && !info_lk_moved[n] &&
          !park_discard[info_lk_path[n]];
      entry_kept[n] = IS_UP && entry_live[n] && dead_q[n] && !lost_q[n] && entry_ok[n] &&
          (xw_q[n] || (info_lk_done[n] && (info_lk_hit[n] || info_lk_park[n])));
      queue_hold[1] = queue_hold[1] || (entry_kept[n] && info_lk_path[n]);
      queue_hold[0] = queue_hold[0] || (entry_kept[n] && !info_lk_path[n]);
      entry_reused[n] = 1'b0;
      for (u = 0; u < CS_NUM_UP; u = u + 1) begin
        if (IS_UP && ort_ing_reuse_valid[u] && cs_ort_cpl_key(
                info_mem[n][CS_IR_HDR_LSB+:CS_ING_CPL_HDR_W]
            ) == ort_ing_reuse_key[u*CS_KEY_W+:CS_KEY_W])
          entry_reused[n] = 1'b1;
      end
    end
  end

  assign park_hold = {|(park_run & park_path), |(park_run & ~park_path)} | queue_hold;

  // A parked TLP that hit on its retry is linked complete and closes good,
  // and one that turned stale is dropped. A parked TLP of a run whose path
  // the failover engine discards is dropped quietly, and a hit of such a TLP
  // closes bad, so nothing the walk of that path re-issues leaves from a
  // slot. The head waits while such a move is pending.
  wire op_path = park_path[retry_slot_q];
  wire op_quiet = op_quiet_q || (park_run[retry_slot_q] && park_discard[op_path]);
  wire op_ended = park_ended[retry_slot_q];
  wire op_sel = op_pend_q && !open_q;
  wire op_go = op_sel && (!stall || op_quiet) && ort_free && !drop_hold;
  wire op_link = op_go && op_hit_q && !op_quiet && !op_ended;
  wire op_stale = op_go && !op_quiet && (!op_hit_q || op_ended);
  wire op_close = op_go && op_hit_q;
  wire op_release = op_go && !op_link;
  wire [NCELLS_W-1:0] op_ncells = park_take_desc[CS_D_NCELLS_LSB+:NCELLS_W];
  wire op_has_cells = op_ncells != {NCELLS_W{1'b0}};
  wire [CS_CLS_W-1:0] op_cls = park_take_desc[CS_D_CLS_LSB+:CS_CLS_W];

  // completion for an unsupported or blocked request
  wire [CS_DW_BITS-1:0] q0 = h_hdr[0+:CS_DW_BITS];
  wire [CS_RID_W+8-1:0] q1_id = h_hdr[CS_DW_BITS+CS_H1_TAG_LSB+:CS_RID_W+8];
  wire [2:0] cpl_status = (h_act == CS_ACT_CPL_CA || h_act == CS_ACT_CPL_ABORT) ? CS_CPL_CA : CS_CPL_UR;
  wire locked = q0[CS_H0_TYPE_LSB+:5] == CS_TYPE_MEM_LK;
  wire [CS_DW_BITS-1:0] c0 = {
    CS_FMT_3DW,
    locked ? CS_TYPE_CPL_LK : CS_TYPE_CPL,
    q0[CS_H0_T9_BIT],
    q0[CS_H0_TC_LSB+:3],
    q0[CS_H0_T8_BIT],
    q0[CS_H0_ATTR2_BIT],
    4'b0000,
    q0[CS_H0_ATTR_LSB+:2],
    2'b00,
    10'd0
  };
  wire [CS_DW_BITS-1:0] c1 = {
    h[CS_IR_CID_LSB+:CS_RID_W], cpl_status, 1'b0, h[CS_IR_BCNT_LSB+:CS_IR_BCNT_W]
  };
  wire [CS_DW_BITS-1:0] c2 = {q1_id, 1'b0, h[CS_IR_LADDR_LSB+:CS_IR_LADDR_W]};
  wire [CS_HDR_BITS-1:0] cpl_hdr = {{CS_DW_BITS{1'b0}}, c2, c1, c0};

  // The descriptor is built for the link the head would make, without the
  // verdict or the stall, because its register is too wide to wait for
  // them. A head that is linked at all is complete unless it is cut through.
  wire respond = (h_act == CS_ACT_CPL_UR) || (h_act == CS_ACT_CPL_CA) || (h_act == CS_ACT_CPL_ABORT);
  wire ct_form = !complete;
  wire has_inline = h[CS_IR_DATA_BIT] && (h[CS_IR_LEN_LSB+:CS_LEN_W] == 10'd1);
  reg [CS_DESC_DATA_W-1:0] desc;
  always @(*) begin
    desc = {CS_DESC_DATA_W{1'b0}};
    if (respond) begin
      desc[CS_D_HDR_LSB+:CS_D_HDR_W] = cpl_hdr;
      desc[CS_D_HPAR_LSB+:CS_D_HPAR_W] = {1'b0, ^c2, ^c1, ^c0};
      desc[CS_D_CLS_LSB+:CS_CLS_W] = CS_CLS_CPL[CS_CLS_W-1:0];
      desc[CS_D_TGT_LSB+:CS_TGT_W] = TGT_OWN;
      desc[CS_D_NOCRED_BIT] = 1'b1;
    end else begin
      desc[CS_D_HDR_LSB+:CS_D_HDR_W] = h_hdr;
      desc[CS_D_HPAR_LSB+:CS_D_HPAR_W] = h[CS_IR_HPAR_LSB+:CS_D_HPAR_W];
      desc[CS_D_DIGEST_LSB+:CS_D_DIGEST_W] = e[CS_ER_DIGEST_LSB+:CS_D_DIGEST_W];
      desc[CS_D_HASDIG_BIT] = h[CS_IR_TD_BIT];
      desc[CS_D_HDR4_BIT] = h[CS_IR_HDR4_BIT];
      desc[CS_D_INLINE_BIT] = has_inline;
      desc[CS_D_NCELLS_LSB+:NCELLS_W] = ct_form ? {NCELLS_W{1'b0}} : h_ncells;
      if (has_inline) desc[CS_D_INLINE_LSB+:CS_DW_BITS] = h[CS_IR_INL_LSB+:CS_DW_BITS];
      else if (!ct_form && h_ncells != {NCELLS_W{1'b0}}) desc[CS_D_CELLS_LSB+:CELLS_W] = head_cells;
      desc[CS_D_CLS_LSB+:CS_CLS_W] = h_cls;
      desc[CS_D_TGT_LSB+:CS_TGT_W] = h[CS_IR_TGT_LSB+:CS_TGT_W];
      desc[CS_D_DCRED_LSB+:CS_DCRED_W] = h_dcred;
      desc[CS_D_POISON_BIT] = h[CS_IR_EP_BIT];
      desc[CS_D_CT_BIT] = ct_form;
      desc[CS_D_DRAINED_BIT] = h_inj && !h[CS_IR_TRACK_BIT];
      desc[CS_D_NOCRED_BIT] = h_inj;
    end
    desc[CS_D_STAMP_LSB+:CS_STAMP_W] = h[CS_IR_STAMP_LSB+:CS_STAMP_W];
  end

  wire [NT-1:0] link_tmask = respond ? {NT{1'b0}} : h[CS_IR_TMASK_LSB+:NT];

  // A hit that the tracker shows voided in the cycle of its close is dropped
  // as stale there, because an earlier part of its request closed bad.
  wire void_now = fin_hit_q && ort_ing_cl_void;

  assign ing_voq_link_valid = link_valid_q && voq_ing_link_ready && !void_now;
  assign ing_voq_link_desc = link_desc_q;
  assign ing_voq_link_tmask = link_tmask_q;

  assign ing_voq_close_valid = close_valid_q;
  assign ing_voq_close_idx = open_idx_q;
  assign ing_voq_close_cells = out_cells_q;
  assign ing_voq_close_ncell = out_ncell_q;
  assign ing_voq_close_bad = close_bad_q || void_now;
  assign ing_voq_close_digest = close_digest_q;

  assign ing_voq_drop_valid = drop_valid_q || (drop_void_q && void_now);
  assign ing_voq_drop_cells = out_cells_q;
  assign ing_voq_drop_ncell = out_ncell_q;
  assign ing_voq_drop_cls = drop_cls_q;

  // cells of the open tlp, published one per cycle so that a follower sees every pointer
  wire coll_head = coll_active && (coll_stamp == h[CS_IR_STAMP_LSB+:CS_STAMP_W]);
  wire [CELLS_W-1:0] source_cells = cells_valid ? head_cells : (crec_valid ? crec_cells : coll_cells);
  wire [2:0] pub_next = pub_count_q[2:0];
  reg source_ok;
  always @(*) begin
    if (cells_valid) source_ok = pub_count_q < head_ncells_written;
    else if (crec_valid) source_ok = pub_count_q < crec_ncells;
    else source_ok = coll_head && !pub_count_q[3] && coll_valid[pub_next];
  end
  wire publish = ct_open_q && source_ok;

  // open-tlp status bus, shown from the cycle after the queues take the link
  wire ct_shown = ct_open_q || close_valid_q;
  reg [CS_CT_W-1:0] ct_bus;
  always @(*) begin
    ct_bus = {CS_CT_W{1'b0}};
    if (ct_shown) begin
      ct_bus[CS_CT_IDX_LSB+:CS_DESC_IDX_W] = open_idx_q;
      ct_bus[CS_CT_NCELLS_LSB+:NCELLS_W] = pub_count_q;
      ct_bus[CS_CT_CELL_LSB+:CS_CELL_W] = pub_cell_q;
    end
    ct_bus[CS_CT_OPEN_BIT] = ct_open_q;
    ct_bus[CS_CT_CLOSED_BIT] = close_valid_q;
    ct_bus[CS_CT_BAD_BIT] = close_valid_q && ing_voq_close_bad;
    if (close_valid_q) ct_bus[CS_CT_DIGEST_LSB+:CS_CT_DIGEST_W] = close_digest_q;
  end
  assign ing_ct = ct_bus;

  // tracker close and lock release
  assign ing_ort_cl_valid = cl_valid_q;
  assign ing_ort_cl_tbl = cl_tbl_q;
  assign ing_ort_cl_idx = cl_idx_q;
  // The tracker closes a voided hold without good by itself, so the good
  // flag leaves its register and does not wait for the void of this cycle.
  assign ing_ort_cl_good = cl_good_q;
  // a link presented to the queues, taken or not
  assign ing_ort_ln_valid = link_valid_q;

  // lookup issue, in fifo order, rewound when an answer says wait
  wire [PW-1:0] lk_entry = lk_ptr_q[PW-1:0];
  wire lk_pending = lk_ptr_q != info_wr_q;
  wire lk_needed = info_mem[lk_entry][CS_IR_LK_BIT] && !info_lk_done[lk_entry];

  // A waiting later part is given up, and asks the tracker with
  // ing_ort_lk_final set, once a new request has taken its key or its dead
  // entry is lost.
  wire give_up = IS_UP && xw_q[lk_entry] && (reuse_q[lk_entry] || entry_reused[lk_entry] ||
      (dead_q[lk_entry] && (lost_q[lk_entry] || !entry_ok[lk_entry])));
  wire [PW:0] answer_entry = lk_pipe_entry_q[LK_STAGES-1];
  wire answer_live = lk_pipe_valid_q[LK_STAGES-1] && ort_ing_lk_done && !lk_pipe_discard_q[LK_STAGES-1]
                   && !lk_pipe_retry_q[LK_STAGES-1];
  wire answer_hit = lk_pipe_valid_q[LK_STAGES-1] && ort_ing_lk_done && ort_ing_lk_hit;
  wire rewind = answer_live && ort_ing_lk_wait;
  // hold the retry until every discarded lookup has answered and its lock is
  // released, or a later part that hit would keep the earlier one waiting
  wire retry_hold = (|(lk_pipe_valid_q & lk_pipe_discard_q)) || release_q || (cl_valid_q && cl_release_q);
  // A parked TLP is asked again when the ingress has nothing new to ask, or
  // between two lookups of a head that waits, and only while no hit of the
  // ingress waits for its close, so a hit on the retry closes in hit order.
  // No new lookup is issued until the retry's outcome has left.
  wire retry_go = IS_UP && (park_count != {PARK_CNT_W{1'b0}}) && !retry_busy_q && !drop_any
                && (lk_pipe_valid_q == {LK_STAGES{1'b0}}) && (open_hits_q == {HITS_W{1'b0}})
                && !cl_valid_q && !release_q && (!lk_pending || waited_q);
  wire [PARK_SLOT_W-1:0] retry_sel = ({1'b0, retry_ptr_q} < park_count) ? retry_ptr_q : {PARK_SLOT_W{1'b0}};
  wire retry_answer = lk_pipe_valid_q[LK_STAGES-1] && lk_pipe_retry_q[LK_STAGES-1] && ort_ing_lk_done;
  wire retry_again = retry_answer && (ort_ing_lk_wait || ort_ing_lk_park);
  wire discard_go = IS_UP && drop_any && !retry_busy_q;
  wire lk_advance = lk_pending && !rewind && !retry_hold && !retry_go && !retry_busy_q;
  wire issue = lk_advance && lk_needed;
  wire [PW:0] lk_scan = lk_advance ? lk_ptr_q + 1'b1 : lk_ptr_q;
  wire [PW:0] lk_after = rewind ? answer_entry : lk_scan;
  wire head_passed = (lk_after == info_rd_q) && finish;

  // A configuration request for the switch's own functions has its poison
  // logged by the configuration space, which ranks it below Unsupported
  // Request, so the ingress does not report it as well.
  wire [CS_ING_TYPE_W-1:0] h_type = h_hdr[CS_H0_TYPE_LSB+:CS_ING_TYPE_W];
  wire h_cfg_own = h[CS_IR_MGMT_BIT] && ((h_type == CS_TYPE_CFG0) || (h_type == CS_TYPE_CFG1));

  // event and header log
  reg [CS_EVT_W-1:0] evt;
  always @(*) begin
    evt = {CS_EVT_W{1'b0}};
    if (finish) begin
      case (verdict)
        V_OVERFLOW: evt[CS_EVT_RX_OVERFLOW] = 1'b1;
        V_DROP: begin
          if (malformed) evt[CS_EVT_MALFORMED] = 1'b1;
          else if (ecrc_err) evt[CS_EVT_ECRC] = 1'b1;
          else if (stale || h_act == CS_ACT_UNEXP) begin
            evt[CS_EVT_STALE_CPL] = 1'b1;
            evt[CS_EVT_UNEXP_CPL] = !h_inj;
          end else if (h_act == CS_ACT_DROP_ACS) evt[CS_EVT_ACS] = 1'b1;
          // a slot's error message that its bridges do not pass goes quietly
          else if (!h[CS_IR_ERRMSG_BIT]) evt[CS_EVT_UR] = 1'b1;
        end
        V_RESPOND: begin
          if (h_act == CS_ACT_CPL_CA) evt[CS_EVT_ACS] = 1'b1;
          else if (h_act == CS_ACT_CPL_ABORT) evt[CS_EVT_CPL_ABORT] = 1'b1;
          else evt[CS_EVT_UR] = 1'b1;
        end
        V_FORWARD: begin
          evt[CS_EVT_POISONED] = h[CS_IR_EP_BIT] && !h_cfg_own;
          evt[CS_EVT_ECRC] = ecrc_err;
        end
        default: evt = {CS_EVT_W{1'b0}};
      endcase
    end
  end

  wire return_credit = finish && !h_inj && (IS_UP != 0 || IS_DS != 0)
                     && (verdict == V_DROP || verdict == V_RESPOND);
  // A parked TLP is reported kept when it is parked, as if it were linked,
  // so the limits that restart with a new link leave room for it. Whatever
  // ends it later returns its credits as held ones.
  wire keep_credit = finish && !h_inj && (IS_UP != 0 || IS_DS != 0) &&
      (verdict == V_FORWARD || verdict == V_PARK);
  wire count_credit = finish && !h_inj && verdict != V_SILENT && verdict != V_OVERFLOW;

  // room per class after this cycle's count
  genvar gc;
  generate
    for (gc = 0; gc < CS_NUM_CLS; gc = gc + 1) begin : g_room
      wire [CS_FC_HDR_W-1:0] lim_hdr = cred_ing_lim_hdr[gc*CS_FC_HDR_W+:CS_FC_HDR_W];
      wire [CS_FC_DATA_W-1:0] lim_data = cred_ing_lim_data[gc*CS_FC_DATA_W+:CS_FC_DATA_W];
      wire take = count_credit && (h_cls == gc[CS_CLS_W-1:0]);
      wire [CS_FC_HDR_W-1:0] hdr_base = lim_hdr - rx_hdr_q[gc] - 1'b1;
      wire [CS_FC_HDR_W-1:0] hdr_taken = lim_hdr - rx_hdr_q[gc] - {{(CS_FC_HDR_W - 2) {1'b0}}, 2'd2};
      wire [CS_FC_DATA_W-1:0] data_base = lim_data - rx_data_q[gc];
      wire [CS_FC_DATA_W-1:0] data_taken = data_base - h_rcred_ext;
      reg [CS_FC_HDR_W-1:0] hdr_left_q;
      reg [CS_FC_DATA_W-1:0] data_left_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hdr_left_q  <= {CS_FC_HDR_W{1'b0}};
          data_left_q <= {CS_FC_DATA_W{1'b0}};
        end else if (cred_ing_rx_clr) begin
          hdr_left_q  <= lim_hdr - 1'b1;
          data_left_q <= lim_data;
        end else begin
          hdr_left_q  <= take ? hdr_taken : hdr_base;
          data_left_q <= take ? data_taken : data_base;
        end
      end

      assign hdr_left[gc*CS_FC_HDR_W+:CS_FC_HDR_W] = hdr_left_q;
      assign data_left[gc*CS_FC_DATA_W+:CS_FC_DATA_W] = data_left_q;
    end
  endgenerate

  // events of a parked TLP that leaves
  reg [CS_EVT_W-1:0] op_evt;
  always @(*) begin
    op_evt = {CS_EVT_W{1'b0}};
    if (op_link) begin
      op_evt[CS_EVT_POISONED] = park_take_desc[CS_D_POISON_BIT];
      op_evt[CS_EVT_ECRC] = park_take_ecrc;
    end else if (op_stale) begin
      op_evt[CS_EVT_ECRC] = park_take_ecrc;
      op_evt[CS_EVT_STALE_CPL] = !park_take_ecrc;
      op_evt[CS_EVT_UNEXP_CPL] = !park_take_ecrc;
    end
  end

  // events of a voided hit, the same as for a completion the tracker misses
  reg [CS_EVT_W-1:0] evt_out;
  always @(*) begin
    evt_out = evt_q;
    if (void_now) begin
      evt_out = {CS_EVT_W{1'b0}};
      evt_out[CS_EVT_ECRC] = evt_ecrc_q;
      evt_out[CS_EVT_STALE_CPL] = !evt_ecrc_q;
      evt_out[CS_EVT_UNEXP_CPL] = !evt_ecrc_q && !evt_inj_q;
    end
  end

  // The class, received credits and injection flag of the head are kept in
  // registers as a copy of the fifo entry, because the room check and the
  // credit counts start from them and a read of the fifo costs most of a
  // cycle. Both the present and the next entry are read, and the pop selects.
  wire [PW-1:0] rd_next = rd + 1'b1;
  wire [CS_IR_W-1:0] rec_here = (rec_valid_p3 && info_wr_q[PW-1:0] == rd) ? rec_p3 : info_mem[rd];
  wire [CS_IR_W-1:0] rec_next = (rec_valid_p3 && info_wr_q[PW-1:0] == rd_next) ? rec_p3 : info_mem[rd_next];
  wire [CS_IR_W-1:0] rec_head = finish ? rec_next : rec_here;

  // Room for a park answer counts the answers already given and not yet
  // parked. The tracker sees it a cycle late and gives no park answer in the
  // cycle after one, which covers the answer it is about to see.
  wire owed_up = answer_live && ort_ing_lk_park && !ort_ing_lk_wait;
  wire owed_down = finish && h_park;
  wire [PARK_CNT_W-1:0] owed_next = park_owed_q + {{PARK_CNT_W - 1{1'b0}}, owed_up}
                                  - {{PARK_CNT_W - 1{1'b0}}, owed_down};
  wire [PARK_CNT_W-1:0] count_next = park_count + {{PARK_CNT_W - 1{1'b0}}, park_put}
                                   - {{PARK_CNT_W - 1{1'b0}}, op_go};
  /* verilator lint_off UNUSEDSIGNAL */  // only the compare is kept
  wire [PARK_CNT_W:0] park_used = {1'b0, owed_next} + {1'b0, count_next};
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (IS_UP) begin : g_park
      cs_ing_park #(
          .SLOTS  (CS_ING_PARK),
          .SLOT_W (PARK_SLOT_W),
          .COUNT_W(PARK_CNT_W),
          .DESC_W (CS_DESC_DATA_W),
          .RCRED_W(CS_IR_RCRED_W),
          .HDR_LSB(CS_D_HDR_LSB),
          .LK_W   (CS_ING_CPL_HDR_W),
          .KEY_W  (CS_KEY_W),
          .NREUSE (CS_NUM_UP)
      ) u_park (
          .clk             (clk),
          .rst_n           (rst_n),
          .park_in_desc    (desc),
          .park_in_rcred   (h_rcred),
          .park_in_ecrc    (ecrc_err),
          .park_in_path    (info_lk_path[rd]),
          .park_in_kept    (h_dead),
          .park_in_ended   (reuse_q[rd] || entry_reused[rd]),
          .park_link_down  (cred_ing_rx_clr),
          .park_put        (park_put),
          .park_take       (op_go),
          .park_take_slot  (retry_slot_q),
          .park_reuse_valid(ort_ing_reuse_valid),
          .park_reuse_key  (ort_ing_reuse_key),
          .park_count      (park_count),
          .park_path       (park_path),
          .park_kept       (park_kept),
          .park_ended      (park_ended),
          .park_retry_slot (retry_sel),
          .park_retry_hdr  (park_retry_hdr),
          .park_take_desc  (park_take_desc),
          .park_take_rcred (park_take_rcred),
          .park_take_ecrc  (park_take_ecrc)
      );
    end else begin : g_no_park
      assign park_count = {PARK_CNT_W{1'b0}};
      assign park_retry_hdr = {CS_ING_CPL_HDR_W{1'b0}};
      assign park_take_desc = {CS_DESC_DATA_W{1'b0}};
      assign park_take_rcred = {CS_IR_RCRED_W{1'b0}};
      assign park_take_ecrc = 1'b0;
      assign park_path = {CS_ING_PARK{1'b0}};
      assign park_kept = {CS_ING_PARK{1'b0}};
      assign park_ended = {CS_ING_PARK{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xw_q    <= {DEPTH{1'b0}};
      dead_q  <= {DEPTH{1'b0}};
      lost_q  <= {DEPTH{1'b0}};
      reuse_q <= {DEPTH{1'b0}};
    end else begin
      for (n = 0; n < DEPTH; n = n + 1) begin
        if (rec_valid_p3 && info_wr_q[PW-1:0] == n[PW-1:0]) begin
          xw_q[n]    <= 1'b0;
          dead_q[n]  <= ing_discard;
          lost_q[n]  <= 1'b0;
          reuse_q[n] <= 1'b0;
        end else begin
          if (IS_UP && answer_live && ort_ing_lk_wait && ort_ing_lk_park &&
              answer_entry[PW-1:0] == n[PW-1:0])
            xw_q[n] <= 1'b1;
          if (ing_discard) dead_q[n] <= 1'b1;
          if (dead_q[n] && (xw_q[n] || info_lk_done[n]) && !entry_ok[n]) lost_q[n] <= 1'b1;
          if (entry_reused[n]) reuse_q[n] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_owed_q <= {PARK_CNT_W{1'b0}};
      ing_ort_park_room <= 1'b0;
      open_hits_q <= {HITS_W{1'b0}};
      retry_busy_q <= 1'b0;
      retry_slot_q <= {PARK_SLOT_W{1'b0}};
      retry_ptr_q <= {PARK_SLOT_W{1'b0}};
      waited_q <= 1'b0;
      op_pend_q <= 1'b0;
      op_hit_q <= 1'b0;
      op_quiet_q <= 1'b0;
      op_idx_q <= {IDX_W{1'b0}};
    end else begin
      park_owed_q <= owed_next;
      ing_ort_park_room <= IS_UP && (park_used < CS_ING_PARK[PARK_CNT_W:0]);
      open_hits_q <= open_hits_q + {{HITS_W - 1{1'b0}}, answer_hit} - {{HITS_W - 1{1'b0}}, cl_valid_q};
      if (rewind) waited_q <= 1'b1;
      else if (retry_go || (answer_live && !ort_ing_lk_wait)) waited_q <= 1'b0;

      // one retry or discard at a time, from its lookup to its move
      if (retry_go) begin
        retry_busy_q <= 1'b1;
        retry_slot_q <= retry_sel;
        retry_ptr_q  <= retry_sel;
        op_quiet_q   <= 1'b0;
      end else if (discard_go) begin
        retry_busy_q <= 1'b1;
        retry_slot_q <= drop_sel;
        op_pend_q    <= 1'b1;
        op_hit_q     <= 1'b0;
        op_quiet_q   <= 1'b1;
      end else if (retry_again) begin
        retry_busy_q <= 1'b0;
        retry_ptr_q  <= retry_slot_q + 1'b1;
      end else if (retry_answer) begin
        op_pend_q <= 1'b1;
        op_hit_q  <= ort_ing_lk_hit;
        op_idx_q  <= ort_ing_lk_idx;
      end else if (op_go) begin
        retry_busy_q <= 1'b0;
        op_pend_q    <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_cls_q   <= {CS_CLS_W{1'b0}};
      head_rcred_q <= {CS_IR_RCRED_W{1'b0}};
      head_inj_q   <= 1'b0;
    end else begin
      head_cls_q   <= rec_head[CS_IR_CLS_LSB+:CS_CLS_W];
      head_rcred_q <= rec_head[CS_IR_RCRED_LSB+:CS_IR_RCRED_W];
      head_inj_q   <= rec_head[CS_IR_INJ_BIT];
    end
  end

  integer s;
  always @(posedge clk) begin
    if (rec_valid_p3) info_mem[info_wr_q[PW-1:0]] <= rec_p3;
    if (end_valid_p2) end_mem[end_wr_q[PW-1:0]] <= end_rec_p2;
    if (ecrc_valid_p4) ecrc_mem[ecrc_wr_q[PW-1:0]] <= ecrc_err_p4;
    if (crec_valid) begin
      cells_mem[cells_wr_q[PW-1:0]]   <= crec_cells;
      cells_n_mem[cells_wr_q[PW-1:0]] <= crec_ncells;
    end
    if (answer_live && !ort_ing_lk_wait) begin
      info_lk_hit[answer_entry[PW-1:0]]   <= ort_ing_lk_hit;
      info_lk_park[answer_entry[PW-1:0]]  <= IS_UP && ort_ing_lk_park;
      info_lk_path[answer_entry[PW-1:0]]  <= ort_ing_lk_path;
      info_lk_moved[answer_entry[PW-1:0]] <= ort_ing_lk_moved;
      info_lk_tbl[answer_entry[PW-1:0]]   <= ort_ing_lk_tbl;
      info_lk_idx[answer_entry[PW-1:0]]   <= ort_ing_lk_idx;
    end else if (answer_live && ort_ing_lk_park) begin
      info_lk_path[answer_entry[PW-1:0]]  <= ort_ing_lk_path;
      info_lk_moved[answer_entry[PW-1:0]] <= ort_ing_lk_moved;
    end
    if (retry_go) begin
      ing_ort_lk_hdr <= park_retry_hdr;
      ing_ort_lk_tbl <= {TBL_W{1'b0}};
    end else if (issue) begin
      ing_ort_lk_hdr <= info_mem[lk_entry][CS_IR_HDR_LSB+:CS_ING_CPL_HDR_W];
      ing_ort_lk_tbl <= info_mem[lk_entry][CS_IR_LKTBL_LSB+:TBL_W];
    end

    // output stage data
    // the head is held while a parked TLP waits to leave, so the pending
    // flag selects its record without waiting for the head's decision
    if (!stall) begin
      link_desc_q  <= op_sel ? park_take_desc : desc;
      link_tmask_q <= link_new ? link_tmask : {NT{1'b0}};
    end
    if (finish) begin
      out_cells_q <= head_cells;
      out_ncell_q <= head_ncells_written;
      drop_cls_q <= h_cls;
      close_digest_q <= e[CS_ER_DIGEST_LSB+:CS_D_DIGEST_W];
      hlog_q <= h_hdr ^ ({{(CS_HDR_BITS - 1) {1'b0}}, h[CS_IR_CONV_BIT]} << CS_H0_TYPE_LSB);
    end else if (op_go) begin
      out_cells_q <= park_take_desc[CS_D_CELLS_LSB+:CELLS_W];
      out_ncell_q <= op_ncells;
      drop_cls_q <= op_cls;
      hlog_q <= park_take_desc[CS_D_HDR_LSB+:CS_HDR_BITS];
    end
    msg_fn_q <= h[CS_IR_MSGFN_LSB+:CS_IR_MSGFN_W];
    msg_fwd_q <= h[CS_IR_MSGFWD_BIT];
    cl_tbl_q <= release_q ? release_tbl_q : (op_sel ? {TBL_W{1'b0}} : info_lk_tbl[rd]);
    cl_idx_q <= release_q ? release_idx_q : (op_sel ? op_idx_q : info_lk_idx[rd]);
    cred_cls_q <= op_sel ? op_cls : h_cls;
    cred_data_q <= op_sel ? park_take_desc[CS_D_DCRED_LSB+:CS_DCRED_W] : h_dcred;
    cred_ret_q <= op_sel ? park_take_rcred : h_rcred;

    if (fin_q) ing_err_hlog <= hlog_q;
    ing_err_msg_code <= hlog_q[CS_DW_BITS+CS_H1_MSG_LSB+:CS_ING_MSG_CODE_W];
    ing_err_msg_fn   <= msg_fn_q;
  end

  integer d;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_wr_q <= {(PW + 1) {1'b0}};
      info_rd_q <= {(PW + 1) {1'b0}};
      lk_ptr_q <= {(PW + 1) {1'b0}};
      end_wr_q <= {(PW + 1) {1'b0}};
      end_rd_q <= {(PW + 1) {1'b0}};
      ecrc_wr_q <= {(PW + 1) {1'b0}};
      ecrc_rd_q <= {(PW + 1) {1'b0}};
      cells_wr_q <= {(PW + 1) {1'b0}};
      cells_rd_q <= {(PW + 1) {1'b0}};
      open_q <= 1'b0;
      ct_open_q <= 1'b0;
      open_idx_q <= {CS_DESC_IDX_W{1'b0}};
      pub_count_q <= {NCELLS_W{1'b0}};
      pub_cell_q <= {CS_CELL_W{1'b0}};
      release_q <= 1'b0;
      lim_valid_q <= 1'b0;
      release_tbl_q <= {TBL_W{1'b0}};
      release_idx_q <= {IDX_W{1'b0}};
      link_valid_q <= 1'b0;
      link_ct_q <= 1'b0;
      close_valid_q <= 1'b0;
      close_bad_q <= 1'b0;
      drop_valid_q <= 1'b0;
      drop_void_q <= 1'b0;
      cl_valid_q <= 1'b0;
      cl_release_q <= 1'b0;
      cl_good_q <= 1'b0;
      fin_hit_q <= 1'b0;
      fin_q <= 1'b0;
      evt_q <= {CS_EVT_W{1'b0}};
      evt_ecrc_q <= 1'b0;
      evt_inj_q <= 1'b0;
      msg_q <= 1'b0;
      keep_q <= 1'b0;
      ret_q <= 1'b0;
      ret_held_q <= 1'b0;
      op_link_q <= 1'b0;
      lk_pipe_valid_q <= {LK_STAGES{1'b0}};
      lk_pipe_discard_q <= {LK_STAGES{1'b0}};
      lk_pipe_retry_q <= {LK_STAGES{1'b0}};
      for (s = 0; s < LK_STAGES; s = s + 1) lk_pipe_entry_q[s] <= {(PW + 1) {1'b0}};
      for (d = 0; d < DEPTH; d = d + 1) info_lk_done[d] <= 1'b0;
      for (s = 0; s < CS_NUM_CLS; s = s + 1) begin
        rx_hdr_q[s]  <= {CS_FC_HDR_W{1'b0}};
        rx_data_q[s] <= {CS_FC_DATA_W{1'b0}};
      end
      ing_ort_lk_valid <= 1'b0;
      ing_ort_lk_upalso <= 1'b0;
      ing_ort_lk_retry <= 1'b0;
      ing_ort_lk_final <= 1'b0;
      ing_cred_rx_valid <= 1'b0;
      ing_cred_rx_cls <= {CS_CLS_W{1'b0}};
      ing_cred_rx_data <= {CS_DCRED_W{1'b0}};
      ing_cred_ret_valid <= 1'b0;
      ing_cred_ret_cls <= {CS_CLS_W{1'b0}};
      ing_cred_ret_data <= {CS_FC_DATA_W{1'b0}};
      ing_cred_ret_held <= 1'b0;
      ing_err_evt <= {CS_EVT_W{1'b0}};
      ing_err_hlog_valid <= 1'b0;
      ing_err_msg_valid <= 1'b0;
      ing_err_msg_fwd <= 1'b0;
    end else begin
      if (rec_valid_p3) begin
        info_wr_q <= info_wr_q + 1'b1;
        info_lk_done[info_wr_q[PW-1:0]] <= 1'b0;
      end
      if (finish) info_rd_q <= info_rd_q + 1'b1;
      lk_ptr_q <= head_passed ? info_rd_q + 1'b1 : lk_after;
      if (end_valid_p2) end_wr_q <= end_wr_q + 1'b1;
      if (finish) end_rd_q <= end_rd_q + 1'b1;
      if (ecrc_valid_p4) ecrc_wr_q <= ecrc_wr_q + 1'b1;
      if (finish && ecrc_check) ecrc_rd_q <= ecrc_rd_q + 1'b1;
      if (crec_valid) cells_wr_q <= cells_wr_q + 1'b1;
      if (finish && h_ncells != {NCELLS_W{1'b0}}) cells_rd_q <= cells_rd_q + 1'b1;

      // open tlp, shown on the bus once the queues have taken its link
      if (ct_link) open_q <= 1'b1;
      else if (finish_open) begin
        open_q <= 1'b0;
        ct_open_q <= 1'b0;
      end
      if (link_valid_q && link_ct_q && voq_ing_link_ready) begin
        ct_open_q   <= 1'b1;
        open_idx_q  <= voq_ing_link_idx;
        pub_count_q <= {NCELLS_W{1'b0}};
      end else if (publish) begin
        pub_count_q <= pub_count_q + 1'b1;
        pub_cell_q  <= source_cells[pub_next*CS_CELL_W+:CS_CELL_W];
      end

      // output stage; a link the queues refuse is held, everything else is
      // shown for one cycle
      if (!stall) begin
        link_valid_q <= link_new || op_link;
        link_ct_q <= ct_link;
      end else if (void_now) link_valid_q <= 1'b0;
      close_valid_q <= finish_open;
      close_bad_q <= finish_open && (verdict != V_FORWARD);
      drop_valid_q <= (ing_voq_drop_valid && !voq_ing_drop_ready)
          || (finish_closed && (verdict != V_FORWARD) && (verdict != V_PARK)
              && (h_ncells != {NCELLS_W{1'b0}}))
          || (op_go && !op_link && op_has_cells);
      drop_void_q <= (finish_closed && (h_ncells != {NCELLS_W{1'b0}})) || (op_link && op_has_cells);
      cl_valid_q <= release_q || (finish && need_ort_close) || op_close;
      cl_release_q <= release_q;
      cl_good_q <= !release_q && ((finish && (verdict == V_FORWARD)) || op_link);
      fin_hit_q <= fin_hit || op_link;

      // answers
      if (answer_live && !ort_ing_lk_wait) info_lk_done[answer_entry[PW-1:0]] <= 1'b1;
      release_q <= lk_pipe_valid_q[LK_STAGES-1] && lk_pipe_discard_q[LK_STAGES-1] &&
          !lk_pipe_retry_q[LK_STAGES-1] && ort_ing_lk_done && ort_ing_lk_hit;
      release_tbl_q <= ort_ing_lk_tbl;
      release_idx_q <= ort_ing_lk_idx;
      ing_ort_lk_valid <= issue || retry_go;
      ing_ort_lk_retry <= retry_go;
      ing_ort_lk_final <= (retry_go && park_ended[retry_sel]) || (issue && give_up);
      if (retry_go) ing_ort_lk_upalso <= 1'b0;
      else if (issue) ing_ort_lk_upalso <= info_mem[lk_entry][CS_IR_UPALSO_BIT];
      lk_pipe_valid_q <= {lk_pipe_valid_q[LK_STAGES-2:0], issue || retry_go};
      lk_pipe_retry_q <= {lk_pipe_retry_q[LK_STAGES-2:0], retry_go};
      lk_pipe_discard_q <= {lk_pipe_discard_q[LK_STAGES-2:0] | {(LK_STAGES - 1) {rewind}}, 1'b0};
      lk_pipe_entry_q[0] <= lk_ptr_q;
      for (s = 1; s < LK_STAGES; s = s + 1) lk_pipe_entry_q[s] <= lk_pipe_entry_q[s-1];

      // received credits
      if (cred_ing_rx_clr) begin
        for (s = 0; s < CS_NUM_CLS; s = s + 1) begin
          rx_hdr_q[s]  <= {CS_FC_HDR_W{1'b0}};
          rx_data_q[s] <= {CS_FC_DATA_W{1'b0}};
        end
      end else if (count_credit) begin
        rx_hdr_q[h_cls]  <= rx_hdr_new;
        rx_data_q[h_cls] <= rx_data_new;
      end

      lim_valid_q <= cred_ing_lim_valid;

      // events and credits, one cycle behind the output stage
      fin_q <= finish || op_go;
      evt_q <= evt | op_evt;
      evt_ecrc_q <= op_sel ? park_take_ecrc : ecrc_err;
      evt_inj_q <= h_inj && !op_sel;
      msg_q <= finish && h[CS_IR_ERRMSG_BIT] && (verdict == V_FORWARD || verdict == V_DROP) && !malformed && !ecrc_err;
      keep_q <= keep_credit;
      ret_q <= return_credit || op_release;
      ret_held_q <= op_release;
      op_link_q <= op_link;
      ing_cred_rx_valid <= keep_q && !void_now;
      ing_cred_rx_cls <= cred_cls_q;
      ing_cred_rx_data <= cred_data_q;
      ing_cred_ret_valid <= ret_q || ((keep_q || op_link_q) && void_now);
      ing_cred_ret_held <= ret_held_q || (op_link_q && void_now);
      ing_cred_ret_cls <= cred_cls_q;
      ing_cred_ret_data <= {{(CS_FC_DATA_W - CS_IR_RCRED_W) {1'b0}}, cred_ret_q};
      ing_err_evt <= evt_out;
      ing_err_hlog_valid <= |evt_out[CS_EVT_COR_LSB-1:0];
      ing_err_msg_valid <= msg_q;
      ing_err_msg_fwd <= msg_q && msg_fwd_q;
    end
  end

endmodule
