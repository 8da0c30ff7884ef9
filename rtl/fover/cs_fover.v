module cs_fover #(
    parameter integer NUM_SLOTS = 8
) (
    clk,
    rst_n,
    cfg_fo_mode_aa,
    cfg_fo_auto,
    cfg_fo_active,
    cfg_fo_affinity,
    cfg_fo_mgmt_path,
    cfg_fo_move_valid,
    cfg_fo_move_src,
    cfg_fo_move_path,
    fo_cfg_bind,
    fo_cfg_held,
    fo_cfg_move_busy,
    fo_cfg_move_done,
    fo_cfg_move_reject,
    dll_fo_active,
    dll_fo_rply_empty,
    dll_fo_seq_next,
    dll_fo_seq_acked,
    egr_fo_idle,
    egr_fo_pend,
    dll_fo_rx_drained,
    ing_fo_idle,
    ort_fo_path_count,
    fo_xb_bind,
    fo_xb_hold,
    cfg_fo_proceed,
    fo_cfg_status,
    fo_err_sp_evt,
    mac_fo_link_up,
    fo_dll_hold,
    fo_dll_rd_start,
    dll_fo_rd_valid,
    dll_fo_rd_sop,
    dll_fo_rd_eop,
    dll_fo_rd_data,
    dll_fo_rd_cnt,
    dll_fo_rd_bad,
    dll_fo_rd_lost,
    fo_dll_rd_ready,
    dll_fo_rd_done,
    fo_dll_purge,
    fo_dll_resume,
    fo_dll_free,
    dll_fo_unacked,
    dll_fo_split,
    fo_ing_discard,
    fo_egr_valid,
    fo_egr_sop,
    fo_egr_eop,
    fo_egr_data,
    fo_egr_cnt,
    fo_egr_cls,
    fo_egr_dcred,
    egr_fo_ready,
    egr_fo_commit,
    cred_fo_np_ok,
    fo_ort_walk_en,
    fo_ort_walk_path,
    fo_ort_walk_ready,
    ort_fo_walk_valid,
    ort_fo_walk_idx,
    ort_fo_walk_hdr,
    ort_fo_walk_kind,
    ort_fo_walk_bad,
    ort_fo_walk_rem,
    ort_fo_walk_idle,
    fo_ort_rw_valid,
    fo_ort_rw_idx,
    fo_ort_rw_path,
    fo_ort_cp_valid,
    fo_ort_cp_idx,
    fo_ort_chk_idx,
    ort_fo_chk_live,
    ort_fo_chk_rem,
    fo_cont_wo_valid,
    fo_cont_wo_port,
    fo_cont_wo_hdr,
    fo_cont_wo_rem,
    fo_cont_wo_bad,
    cont_fo_wo_ready
);

  /* verilator lint_off UNUSEDPARAM */  // shared include files, most fields unused here
  `include "cs_params.vh"
  `include "cs_tlp.vh"
  `include "cs_ort.vh"
  `include "cs_fover.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NS = NUM_SLOTS + 3;
  localparam integer SRC_MGMT = NUM_SLOTS + 2;
  localparam integer SRC_W = 4;
  localparam integer MV_W = 2;
  localparam integer SETTLE_W = 3;
  localparam integer NP = CS_NUM_UP;
  localparam integer W = CS_UP_DW;
  localparam integer CW = $clog2(CS_UP_DW) + 1;
  localparam integer BEAT_W = W * CS_DW_BITS;
  localparam integer RUN_W = 3;
  localparam integer DRAIN_W = 2;
  localparam integer FO_COUNT_W = CS_FO_STS_COUNT_W;
  localparam integer DISCARD_W = 4;
  localparam integer DOWN_W = 2;

  // A dead port is released or resumed only once its DL-down is this many
  // cycles old. A TLP numbered in the DL-down cycle shows as unacknowledged a
  // cycle later, a path rewrite in flight reaches the tracker's count two
  // cycles later, and the split flag follows the replay buffer's freeze, which
  // an ACK taken in the last live cycle delays by two cycles.
  localparam integer DOWN_SETTLE = 3;

  // cycles the dead port's receive side and ingress must stay empty, so that
  // the tracker has taken the close of the last completion
  localparam integer ING_DRAIN = 3;

  // A dead port whose receive side or ingress is still busy this many cycles
  // after its egress rolled back is given up on, so that the failover ends.
  // The bound leaves the first replayed TLP inside 512 cycles of DL-down.
  localparam integer DRAIN_WAIT = 256;
  localparam integer DRAIN_WAIT_W = 9;
  localparam integer SKIP_COUNT_W = CS_FO_STS_SKIP_W;

  // cycles after the walk of a dead path within which every write-off it
  // made should have had its completion
  localparam integer ANSWER_WAIT = 1024;
  localparam integer ANSWER_W = 11;

  // cycles from the hold until the crossbar has answered every request of
  // the source, one more than the crossbar needs because the hold is
  // registered
  localparam integer SETTLE = CS_DESC_RD_LAT + 3;

  // cycles a run waits for the dead ingress to drop what it holds once told
  // to discard it
  localparam integer DISCARD_WAIT = 15;

  // cycles from the non-posted hold of the walk until the credits of every
  // request granted before it show in the destination's credit count
  localparam integer RSV_SETTLE = SETTLE + 2;

  input wire clk;
  input wire rst_n;
  // configuration from the vendor capability
  input wire cfg_fo_mode_aa;
  input wire cfg_fo_auto;
  input wire cfg_fo_active;
  input wire [NUM_SLOTS-1:0] cfg_fo_affinity;
  input wire cfg_fo_mgmt_path;
  input wire cfg_fo_move_valid;
  input wire [SRC_W-1:0] cfg_fo_move_src;
  input wire cfg_fo_move_path;
  // status to the vendor capability
  output wire [NS-1:0] fo_cfg_bind;
  output wire [NS-1:0] fo_cfg_held;
  output wire fo_cfg_move_busy;
  output reg fo_cfg_move_done;
  output reg fo_cfg_move_reject;
  // upstream paths
  input wire [CS_NUM_UP-1:0] dll_fo_active;
  input wire [CS_NUM_UP-1:0] dll_fo_rply_empty;
  input wire [CS_NUM_UP*CS_SEQ_W-1:0] dll_fo_seq_next;
  input wire [CS_NUM_UP*CS_SEQ_W-1:0] dll_fo_seq_acked;
  input wire [CS_NUM_UP-1:0] egr_fo_idle;
  input wire [CS_NUM_UP*CS_FO_PEND_W-1:0] egr_fo_pend;
  input wire [CS_NUM_UP-1:0] dll_fo_rx_drained;
  input wire [CS_NUM_UP-1:0] ing_fo_idle;
  input wire [CS_NUM_UP*CS_ORT_CNT_W-1:0] ort_fo_path_count;
  // crossbar
  output wire [NS-1:0] fo_xb_bind;
  output reg [NS*CS_NUM_CLS-1:0] fo_xb_hold;
  // failover command and status
  input wire cfg_fo_proceed;
  output wire [CS_FO_STS_W-1:0] fo_cfg_status;
  output reg [CS_FO_EVT_W-1:0] fo_err_sp_evt;
  input wire [NP-1:0] mac_fo_link_up;
  // replay read ports of UP0 and UP1
  output wire [NP-1:0] fo_dll_hold;
  output reg [NP-1:0] fo_dll_rd_start;
  input wire [NP-1:0] dll_fo_rd_valid;
  input wire [NP-1:0] dll_fo_rd_sop;
  input wire [NP-1:0] dll_fo_rd_eop;
  input wire [NP*BEAT_W-1:0] dll_fo_rd_data;
  input wire [NP*CW-1:0] dll_fo_rd_cnt;
  input wire [NP-1:0] dll_fo_rd_bad;
  input wire [NP-1:0] dll_fo_rd_lost;
  output wire [NP-1:0] fo_dll_rd_ready;
  input wire [NP-1:0] dll_fo_rd_done;
  output reg [NP-1:0] fo_dll_purge;
  output reg [NP-1:0] fo_dll_resume;
  output wire [NP-1:0] fo_dll_free;
  input wire [NP-1:0] dll_fo_unacked;
  input wire [NP-1:0] dll_fo_split;
  // dead ingresses given up on
  output wire [NP-1:0] fo_ing_discard;
  // failover streams of UP0 and UP1
  output wire [NP-1:0] fo_egr_valid;
  output wire [NP-1:0] fo_egr_sop;
  output wire [NP-1:0] fo_egr_eop;
  output wire [NP*BEAT_W-1:0] fo_egr_data;
  output wire [NP*CW-1:0] fo_egr_cnt;
  output wire [NP*CS_CLS_W-1:0] fo_egr_cls;
  output wire [NP*CS_DCRED_W-1:0] fo_egr_dcred;
  input wire [NP-1:0] egr_fo_ready;
  input wire [NP-1:0] egr_fo_commit;
  input wire [NP-1:0] cred_fo_np_ok;
  // tracker walk
  output wire fo_ort_walk_en;
  output wire fo_ort_walk_path;
  output wire fo_ort_walk_ready;
  input wire ort_fo_walk_valid;
  input wire [CS_ORT_UP_IDX_W-1:0] ort_fo_walk_idx;
  input wire [CS_HDR_BITS-1:0] ort_fo_walk_hdr;
  input wire [CS_ORT_KIND_W-1:0] ort_fo_walk_kind;
  input wire ort_fo_walk_bad;
  input wire [CS_BCNT_W-1:0] ort_fo_walk_rem;
  input wire ort_fo_walk_idle;
  output wire fo_ort_rw_valid;
  output wire [CS_ORT_UP_IDX_W-1:0] fo_ort_rw_idx;
  output wire fo_ort_rw_path;
  output wire fo_ort_cp_valid;
  output wire [CS_ORT_UP_IDX_W-1:0] fo_ort_cp_idx;
  output wire [CS_FO_CHK_N*CS_ORT_UP_IDX_W-1:0] fo_ort_chk_idx;
  input wire [CS_FO_CHK_N-1:0] ort_fo_chk_live;
  input wire [CS_FO_CHK_N*CS_BCNT_W-1:0] ort_fo_chk_rem;
  // write-off
  output wire fo_cont_wo_valid;
  output wire fo_cont_wo_port;
  output wire [CS_HDR_BITS-1:0] fo_cont_wo_hdr;
  output wire [CS_BCNT_W-1:0] fo_cont_wo_rem;
  output wire fo_cont_wo_bad;
  input wire cont_fo_wo_ready;

  // move states
  localparam [MV_W-1:0] MV_IDLE = 2'd0;
  localparam [MV_W-1:0] MV_STOP = 2'd1;
  localparam [MV_W-1:0] MV_COMMIT = 2'd2;
  localparam [MV_W-1:0] MV_WAIT = 2'd3;

  // failover run states
  localparam [RUN_W-1:0] RUN_IDLE = 3'd0;
  localparam [RUN_W-1:0] RUN_DRAIN = 3'd1;
  localparam [RUN_W-1:0] RUN_WAIT = 3'd2;
  localparam [RUN_W-1:0] RUN_XFER = 3'd3;
  localparam [RUN_W-1:0] RUN_WALK = 3'd4;
  localparam [RUN_W-1:0] RUN_END = 3'd5;

  reg [NS-1:0] fo_bind_q;
  reg [NS-1:0] fo_ovr_valid_q;
  reg [NS-1:0] fo_ovr_path_q;
  reg [NS-1:0] fo_mode_path_q;
  reg [MV_W-1:0] fo_state_q[0:NS-1];
  reg [SETTLE_W-1:0] fo_settle_q[0:NS-1];
  reg [NS-1:0] fo_mode_path;
  reg [NS-1:0] fo_target;
  reg [NS-1:0] fo_upstream;
  reg [NS-1:0] fo_moving;
  reg [NS-1:0] fo_dead;
  reg [NS-1:0] fo_rebind;
  reg [NS-1:0] fo_committed;
  reg [CS_SEQ_W-1:0] fo_mark_q[0:NS-1];
  reg [CS_FO_PEND_W-1:0] fo_pend_q[0:NS-1];
  reg [CS_SEQ_W-1:0] fo_old_next;
  reg [CS_SEQ_W-1:0] fo_old_acked;
  reg [CS_SEQ_W-1:0] fo_since_mark;
  reg [NS-1:0] fo_np_held;
  reg [NP-1:0] fo_bound_any;
  wire [NP-1:0] fo_clean;
  reg [NS-1:0] fo_can_move;
  wire fo_cmd_ok;
  integer s;

  // failover run
  reg [RUN_W-1:0] run_state_q;
  reg run_src_q;
  reg run_dst_q;
  reg run_own_q;
  reg run_rd_done_q;
  reg [SETTLE_W-1:0] run_rsv_wait_q;
  wire run_rsv;
  reg [NP-1:0] run_rd_busy_q;
  reg [NP-1:0] run_discard_q;
  reg [NP-1:0] run_purging_q;
  reg [NP-1:0] run_own_pend_q;
  reg [NP-1:0] run_own_xfer_q;
  reg [NP-1:0] run_xfered_q;
  wire [NP-1:0] run_xfer_owed;
  wire [NP-1:0] run_held_back;
  reg [NP*NP-1:0] run_ahead_q;
  wire run_first;
  reg [NP-1:0] run_note_q;
  reg [NP-1:0] run_behind_q;
  reg [NP-1:0] run_extra_q;
  wire [NP-1:0] run_extra;
  reg run_extra_last_q;
  wire [NP-1:0] run_link_kept;
  wire [NP-1:0] run_last_link;
  reg run_part_q;
  reg run_no_choice_q;
  reg [DRAIN_W-1:0] run_quiet_q[0:NP-1];
  reg [DOWN_W-1:0] run_down_age_q[0:NP-1];
  wire [NP-1:0] run_settled;
  reg [FO_COUNT_W-1:0] run_count_q;
  reg [DRAIN_WAIT_W-1:0] run_wait_q;
  reg [SKIP_COUNT_W-1:0] run_skip_count_q;
  reg [NP-1:0] run_walked_q;
  reg [NP-1:0] run_unanswered_q;
  reg [ANSWER_W-1:0] run_answer_q[0:NP-1];
  wire run_wait_over;
  wire run_drain_go;
  wire [NP-1:0] run_tracked;
  wire [NP-1:0] run_holds;
  wire [NP-1:0] run_work;
  wire [NP-1:0] run_drained;
  wire run_busy = run_state_q != RUN_IDLE;
  wire run_abort;
  wire run_xfer_end;
  wire run_walk_end;
  wire xfer_empty;
  wire xfer_flushing;
  wire [NP-1:0] run_own_go;
  wire [NP-1:0] run_resume_ok;
  reg [NP-1:0] run_resumed_q;
  wire run_resume_any = |run_resume_ok;
  wire run_resume_sel = run_resume_ok[run_first] ? run_first : !run_first;
  wire run_can_start;

  // held entries freed in read order
  wire free_fire;
  wire free_pend;

  // dead ingresses told to drop what they hold
  reg [NP-1:0] run_discard_ing_q;
  reg [DISCARD_W-1:0] run_discard_wait_q;
  wire run_discard_busy = run_discard_ing_q[run_src_q] && !ing_fo_idle[run_src_q] &&
      run_discard_wait_q != DISCARD_WAIT[DISCARD_W-1:0];
  wire walk_done;
  wire ri_valid;
  wire [CS_HDR_BITS-1:0] ri_hdr;
  wire ri_ready;

  // binding each source would have from the mode registers
  always @* begin
    fo_bound_any = {NP{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      fo_upstream[s]  = (s >= CS_PORT_DS0);
      fo_mode_path[s] = 1'b0;
      if (s >= CS_PORT_DS0 && s < SRC_MGMT)
        fo_mode_path[s] = cfg_fo_mode_aa ? cfg_fo_affinity[s-CS_PORT_DS0] : cfg_fo_active;
      else if (s == SRC_MGMT) fo_mode_path[s] = cfg_fo_mode_aa ? cfg_fo_mgmt_path : cfg_fo_active;
      fo_target[s] = fo_ovr_valid_q[s] ? fo_ovr_path_q[s] : fo_mode_path[s];
      fo_moving[s] = fo_state_q[s] != MV_IDLE;
      fo_dead[s] = fo_upstream[s] && (!dll_fo_active[fo_bind_q[s]] || run_own_xfer_q[fo_bind_q[s]] ||
          run_held_back[fo_bind_q[s]]);
      fo_np_held[s] = fo_upstream[s] && ((run_rsv && fo_bind_q[s] == run_dst_q) ||
          run_own_pend_q[fo_bind_q[s]] || run_xfered_q[!fo_bind_q[s]]);
      fo_can_move[s] = dll_fo_active[fo_target[s]] &&
          (dll_fo_active[fo_bind_q[s]] || fo_clean[fo_bind_q[s]]) &&
          !(run_busy && fo_bind_q[s] == run_src_q);

      // A moving source waits until the descriptors its old egress had
      // issued when the source was stopped have committed or been rolled
      // back, which is every sequence number they can take, and then until
      // the host has acknowledged the last of those sequence numbers.
      fo_old_next = dll_fo_seq_next[fo_bind_q[s]*CS_SEQ_W+:CS_SEQ_W];
      fo_old_acked = dll_fo_seq_acked[fo_bind_q[s]*CS_SEQ_W+:CS_SEQ_W];
      fo_since_mark = fo_old_next - fo_mark_q[s];
      fo_committed[s] = egr_fo_idle[fo_bind_q[s]] ||
          (fo_since_mark >= {{(CS_SEQ_W - CS_FO_PEND_W) {1'b0}}, fo_pend_q[s]});
      fo_rebind[s] = (fo_state_q[s] == MV_WAIT) && (dll_fo_rply_empty[fo_bind_q[s]] ||
          (fo_since_mark >= fo_old_next - fo_old_acked - 1'b1));
      if (fo_upstream[s]) fo_bound_any[fo_bind_q[s]] = 1'b1;
    end
  end

  // directed move command
  assign fo_cmd_ok = cfg_fo_move_valid && ({1'b0, cfg_fo_move_src} >= CS_PORT_DS0[SRC_W:0]) &&
      ({1'b0, cfg_fo_move_src} <= SRC_MGMT[SRC_W:0]) && dll_fo_active[cfg_fo_move_path];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_ovr_valid_q     <= {NS{1'b0}};
      fo_ovr_path_q      <= {NS{1'b0}};
      fo_mode_path_q     <= {NS{1'b0}};
      fo_cfg_move_reject <= 1'b0;
    end else begin
      fo_mode_path_q     <= fo_mode_path;
      fo_cfg_move_reject <= cfg_fo_move_valid && !fo_cmd_ok;

      // a change of the mode registers ends an override
      fo_ovr_valid_q     <= fo_ovr_valid_q & ~(fo_mode_path ^ fo_mode_path_q);
      for (s = 0; s < NS; s = s + 1) begin
        if (fo_cmd_ok && cfg_fo_move_src == s[SRC_W-1:0]) begin
          fo_ovr_valid_q[s] <= 1'b1;
          fo_ovr_path_q[s]  <= cfg_fo_move_path;
        end
      end
    end
  end

  // per-path state of the failover
  genvar g;
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_path
      assign run_tracked[g] = ort_fo_path_count[g*CS_ORT_CNT_W+:CS_ORT_CNT_W] != {CS_ORT_CNT_W{1'b0}};

      // a path with nothing in flight or tracked can be left without the failover sequence
      assign fo_clean[g] = run_settled[g] && dll_fo_rply_empty[g] && egr_fo_idle[g] && !run_tracked[g];
      assign run_holds[g] = !dll_fo_active[g] && (dll_fo_unacked[g] || run_tracked[g]);
      assign run_work[g] = !run_purging_q[g] && !fo_dll_purge[g] && !dll_fo_active[g] &&
          (dll_fo_unacked[g] || (run_tracked[g] && !run_walked_q[g]) || fo_bound_any[g] || run_xfered_q[g]);
      assign run_drained[g] = run_quiet_q[g] == ING_DRAIN[DRAIN_W-1:0] && egr_fo_idle[g];
      assign fo_dll_free[g] = free_fire && run_src_q == g[0];

      // Held TLPs still to be sent, of a dead path or of a path that came
      // back. Every transfer ends before any walk starts, so that re-issued
      // reads follow every replayed posted write.
      assign run_xfer_owed[g] = dll_fo_active[g] ? run_own_xfer_q[g] :
          !run_purging_q[g] && !fo_dll_purge[g] && !run_xfered_q[g] && (dll_fo_unacked[g] || !run_settled[g]);

      // sources of a path that came back wait for the other path's transfer
      assign run_held_back[g] = run_own_pend_q[g] && run_xfer_owed[1-g];

      // a path that came back sends its own range when it is the oldest
      // held, and walks only once the other path's transfer is done
      assign run_own_go[g] = run_own_pend_q[g] && dll_fo_active[g] &&
          !(run_xfer_owed[1-g] && (run_first != g[0] || !run_own_xfer_q[g]));
      // a path is not resumed while the other trains, whether resumed or
      // free to train because it held nothing
      assign run_resume_ok[g] = run_work[g] && run_settled[g] && mac_fo_link_up[g] && !run_rd_busy_q[g] &&
          !run_extra[g] && !(mac_fo_link_up[1-g] && (run_resumed_q[1-g] || fo_dll_resume[1-g] || !run_work[1-g]));

      // a resumed path is training until it is up or its link drops
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) run_resumed_q[g] <= 1'b0;
        else if (dll_fo_active[g] || !mac_fo_link_up[g]) run_resumed_q[g] <= 1'b0;
        else if (fo_dll_resume[g]) run_resumed_q[g] <= 1'b1;
      end

      // a dead path whose held tlps are across and whose walk waits for the
      // other path's transfer
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) run_xfered_q[g] <= 1'b0;
        else if (dll_fo_active[g] || !dll_fo_active[1-g] || (run_state_q == RUN_WALK && run_src_q == g[0]))
          run_xfered_q[g] <= 1'b0;
        else if (run_xfer_end && !run_own_q && !run_part_q && run_src_q == g[0] && run_xfer_owed[1-g])
          run_xfered_q[g] <= 1'b1;
      end

      // age of the DL-down
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) run_down_age_q[g] <= {DOWN_W{1'b0}};
        else if (dll_fo_active[g]) run_down_age_q[g] <= {DOWN_W{1'b0}};
        else if (!run_settled[g]) run_down_age_q[g] <= run_down_age_q[g] + 1'b1;
      end

      assign run_settled[g] = run_down_age_q[g] == DOWN_SETTLE[DOWN_W-1:0];

      // Every DL-down is noted, and the range it kept is placed once
      // settled, when the data link layer shows it.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) run_note_q[g] <= 1'b0;
        else if (dll_fo_active[g] || run_settled[g]) run_note_q[g] <= 1'b0;
        else if (run_down_age_q[g] == {DOWN_W{1'b0}}) run_note_q[g] <= 1'b1;
      end

      // a live path whose last link's range is not the oldest held range
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) run_behind_q[g] <= 1'b0;
        else if (dll_fo_active[g]) run_behind_q[g] <= dll_fo_split[g] && run_first != g[0];
      end

      // A path that dies behind keeps the other path's copies that its host
      // has not acknowledged on its link, ahead of its own last link's
      // range. They are the oldest TLPs, and the path is not resumed while
      // it holds them, because its data link layer can keep no third range.
      assign run_link_kept[g] = dll_fo_seq_next[g*CS_SEQ_W+:CS_SEQ_W] - 1'b1 !=
          dll_fo_seq_acked[g*CS_SEQ_W+:CS_SEQ_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) run_extra_q[g] <= 1'b0;
        else if (dll_fo_active[g] || (run_extra_q[g] && !run_link_kept[g])) run_extra_q[g] <= 1'b0;
        else if (run_note_q[g] && run_settled[g] && run_behind_q[g] && dll_fo_split[g] && run_link_kept[g])
          run_extra_q[g] <= 1'b1;
      end

      // the copies are gone as soon as the last free shows, before the next run
      assign run_extra[g] = run_extra_q[g] && run_link_kept[g] && !dll_fo_active[g];

      // copies sent on the path's last link, ahead of any held range
      assign run_last_link[g] = run_own_xfer_q[g] ? dll_fo_split[g] : dll_fo_unacked[g];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) run_quiet_q[g] <= {DRAIN_W{1'b0}};
        else if (dll_fo_active[g] || !dll_fo_rx_drained[g] || !ing_fo_idle[g])
          run_quiet_q[g] <= {DRAIN_W{1'b0}};
        else if (run_quiet_q[g] != ING_DRAIN[DRAIN_W-1:0]) run_quiet_q[g] <= run_quiet_q[g] + 1'b1;
      end

      // The walk of a dead path ends when every entry has been visited. Its
      // written-off entries stay on it until their completions arrive, and a
      // path whose entries outlast ANSWER_WAIT is flagged, never walked again
      // while it stays down.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          run_walked_q[g] <= 1'b0;
          run_answer_q[g] <= {ANSWER_W{1'b0}};
          run_unanswered_q[g] <= 1'b0;
        end else begin
          if (dll_fo_active[g] || !run_tracked[g]) run_walked_q[g] <= 1'b0;
          else if (run_state_q == RUN_END && !run_own_q && run_src_q == g[0])
            run_walked_q[g] <= 1'b1;
          if (!run_walked_q[g]) run_answer_q[g] <= {ANSWER_W{1'b0}};
          else if (run_answer_q[g] != ANSWER_WAIT[ANSWER_W-1:0])
            run_answer_q[g] <= run_answer_q[g] + 1'b1;
          run_unanswered_q[g] <= run_walked_q[g] && run_answer_q[g] == ANSWER_WAIT[ANSWER_W-1:0];
        end
      end
    end
  endgenerate

  // every dl-down of an upstream port keeps its replay buffer, and the port
  // stays down until the sequence purges it
  assign fo_dll_hold = {NP{1'b1}};

  // The ranges still to send form one list, oldest first, with a path's
  // last link's range (while split) ahead of its held range. Bit {a, b} of
  // run_ahead_q is set while UP0's range of kind a is ahead of UP1's range
  // of kind b, kind 1 being the last link's range. The oldest range is that
  // of the path whose front range is ahead, unless a path holds the other
  // path's copies ahead of both (the one that died last, when both do).
  assign run_first = (|run_extra) ? (run_extra[1] && (!run_extra[0] || run_extra_last_q)) :
      !(run_xfer_owed[0] && (!run_xfer_owed[1] || run_ahead_q[{dll_fo_split[0], dll_fo_split[1]}]));

  assign run_abort = (run_state_q == RUN_DRAIN || run_state_q == RUN_WAIT || run_state_q == RUN_XFER ||
      run_state_q == RUN_WALK) && (!dll_fo_active[run_dst_q] || (!run_own_q && dll_fo_active[run_src_q]));
  // A run on the path's own link releases its sources only once every copy
  // has committed and freed its held TLP, because the copies may use the
  // data link layer's reserve and new TLPs must not.
  assign run_xfer_end = run_state_q == RUN_XFER && run_rd_done_q && xfer_empty && !run_discard_busy &&
      !(run_own_q && free_pend) && !run_abort;
  assign run_walk_end = run_state_q == RUN_WALK && walk_done && !free_pend && !run_abort;

  // The destination's non-posted credits are kept for the re-issued reads
  // from the start of a run whose source path has tracked requests, because
  // a request already on its way to the destination egress would otherwise
  // take them while the transfer runs. A directed run waiting for PROCEED
  // holds nothing.
  assign run_rsv = run_state_q == RUN_WALK || run_state_q == RUN_END ||
      ((run_state_q == RUN_DRAIN || run_state_q == RUN_XFER) && run_tracked[run_src_q]);

  // the dead port is given up on once its egress has rolled back and the
  // wait has run out
  assign run_wait_over = egr_fo_idle[run_src_q] && run_wait_q == DRAIN_WAIT[DRAIN_WAIT_W-1:0];
  assign run_drain_go = run_drained[run_src_q] || run_wait_over;
  assign run_can_start = !xfer_flushing && !free_pend;

  // A dead port whose drain was given up on drops what reaches its ingress
  // from then on until it is up again, except the write-off completions
  // injected for the walk.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_discard_ing_q  <= {NP{1'b0}};
      run_discard_wait_q <= {DISCARD_W{1'b0}};
    end else begin
      run_discard_ing_q <= run_discard_ing_q & ~dll_fo_active;
      if (run_state_q == RUN_DRAIN && !run_abort && run_wait_over && !run_drained[run_src_q])
        run_discard_ing_q[run_src_q] <= 1'b1;
      if (run_state_q != RUN_XFER) run_discard_wait_q <= {DISCARD_W{1'b0}};
      else if (run_discard_busy) run_discard_wait_q <= run_discard_wait_q + 1'b1;
    end
  end

  assign fo_ing_discard = run_discard_ing_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_state_q      <= RUN_IDLE;
      run_src_q        <= 1'b0;
      run_dst_q        <= 1'b0;
      run_own_q        <= 1'b0;
      run_rd_done_q    <= 1'b0;
      run_rsv_wait_q   <= {SETTLE_W{1'b0}};
      run_rd_busy_q    <= {NP{1'b0}};
      run_discard_q    <= {NP{1'b0}};
      run_purging_q    <= {NP{1'b0}};
      run_own_pend_q   <= {NP{1'b0}};
      run_own_xfer_q   <= {NP{1'b0}};
      run_ahead_q      <= {(NP * NP) {1'b0}};
      run_extra_last_q <= 1'b0;
      run_part_q       <= 1'b0;
      run_no_choice_q  <= 1'b0;
      run_count_q      <= {FO_COUNT_W{1'b0}};
      run_wait_q       <= {DRAIN_WAIT_W{1'b0}};
      run_skip_count_q <= {SKIP_COUNT_W{1'b0}};
      fo_dll_rd_start  <= {NP{1'b0}};
      fo_dll_purge     <= {NP{1'b0}};
      fo_dll_resume    <= {NP{1'b0}};
      fo_err_sp_evt    <= {CS_FO_EVT_W{1'b0}};
    end else begin
      fo_dll_rd_start <= {NP{1'b0}};
      fo_dll_purge    <= {NP{1'b0}};
      fo_dll_resume   <= {NP{1'b0}};
      fo_err_sp_evt   <= {CS_FO_EVT_W{1'b0}};

      // after both paths were down the returning path is the only choice, so
      // a directed failover onto it does not wait for PROCEED
      if (!dll_fo_active[0] && !dll_fo_active[1]) run_no_choice_q <= 1'b1;
      else if (dll_fo_active[0] && dll_fo_active[1]) run_no_choice_q <= 1'b0;

      // reads of the held buffers
      run_rd_busy_q <= (run_rd_busy_q | fo_dll_rd_start) & ~dll_fo_rd_done;
      run_discard_q <= run_discard_q & ~dll_fo_rd_done;
      run_purging_q <= (run_purging_q | fo_dll_purge) & dll_fo_unacked;

      // dead paths without anything to transfer are released once settled
      for (s = 0; s < NP; s = s + 1) begin
        if (!dll_fo_active[s] && run_settled[s] && !run_work[s] && !run_rd_busy_q[s] &&
            !(run_busy && run_src_q == s[0]))
          fo_dll_purge[s] <= 1'b1;
      end

      // re-issued reads wait until the grants made before the hold have
      // taken their credits
      if (run_state_q != RUN_WALK) run_rsv_wait_q <= {SETTLE_W{1'b0}};
      else if (run_rsv_wait_q != RSV_SETTLE[SETTLE_W-1:0]) run_rsv_wait_q <= run_rsv_wait_q + 1'b1;

      case (run_state_q)
        RUN_IDLE: begin
          run_rd_done_q <= 1'b0;
          run_wait_q <= {DRAIN_WAIT_W{1'b0}};
          if (!run_can_start) begin
            run_state_q <= RUN_IDLE;
          end else if (run_own_go[0] && !run_rd_busy_q[0]) begin
            run_state_q        <= dll_fo_unacked[0] ? RUN_XFER : RUN_WALK;
            run_src_q          <= 1'b0;
            run_dst_q          <= 1'b0;
            run_own_q          <= 1'b1;
            run_own_xfer_q[0]  <= dll_fo_unacked[0];
            run_part_q         <= dll_fo_split[0];
            fo_dll_rd_start[0] <= dll_fo_unacked[0];
          end else if (run_own_go[1] && !run_rd_busy_q[1]) begin
            run_state_q        <= dll_fo_unacked[1] ? RUN_XFER : RUN_WALK;
            run_src_q          <= 1'b1;
            run_dst_q          <= 1'b1;
            run_own_q          <= 1'b1;
            run_own_xfer_q[1]  <= dll_fo_unacked[1];
            run_part_q         <= dll_fo_split[1];
            fo_dll_rd_start[1] <= dll_fo_unacked[1];
          end else if (run_work[0] && dll_fo_active[1] && !run_rd_busy_q[0] && !run_resumed_q[0] &&
                       !(run_xfer_owed[1] && (run_xfered_q[0] || run_first))) begin
            run_state_q <= run_xfered_q[0] ? RUN_WALK : RUN_DRAIN;
            run_src_q   <= 1'b0;
            run_dst_q   <= 1'b1;
            run_own_q   <= 1'b0;
          end else if (run_work[1] && dll_fo_active[0] && !run_rd_busy_q[1] && !run_resumed_q[1] &&
                       !(run_xfer_owed[0] && (run_xfered_q[1] || !run_first))) begin
            run_state_q <= run_xfered_q[1] ? RUN_WALK : RUN_DRAIN;
            run_src_q   <= 1'b1;
            run_dst_q   <= 1'b0;
            run_own_q   <= 1'b0;
          end else if (!dll_fo_active[0] && !dll_fo_active[1]) begin
            // With both paths down, a path whose link returns comes back with
            // its held tlps, which it sends itself once any older copies held
            // by the other path are across, and then re-issues its reads. One
            // path is resumed at a time, the one with the older copies first,
            // so that both transfers run on one link and the other stays down
            // until its tlps have crossed.
            if (run_resume_any) begin
              fo_dll_resume[run_resume_sel] <= 1'b1;
              run_own_pend_q[run_resume_sel] <= run_own_pend_q[run_resume_sel] ||
                  dll_fo_unacked[run_resume_sel] || run_tracked[run_resume_sel] || fo_bound_any[run_resume_sel];
              run_own_xfer_q[run_resume_sel] <= run_own_xfer_q[run_resume_sel] ||
                  dll_fo_unacked[run_resume_sel];
            end
          end
        end
        RUN_DRAIN: begin
          if (egr_fo_idle[run_src_q] && run_wait_q != DRAIN_WAIT[DRAIN_WAIT_W-1:0])
            run_wait_q <= run_wait_q + 1'b1;
          if (!run_abort && run_drain_go && !run_drained[run_src_q] && !(&run_skip_count_q))
            run_skip_count_q <= run_skip_count_q + 1'b1;
          if (run_abort) run_state_q <= RUN_IDLE;
          else if (run_drain_go) begin
            if (cfg_fo_auto || run_no_choice_q) begin
              run_state_q <= RUN_XFER;
              run_part_q <= dll_fo_split[run_src_q];
              fo_dll_rd_start[run_src_q] <= 1'b1;
            end else begin
              run_state_q <= RUN_WAIT;
              fo_err_sp_evt[CS_FO_EVT_WAIT] <= 1'b1;
            end
          end
        end
        RUN_WAIT: begin
          if (run_abort) run_state_q <= RUN_IDLE;
          else if (cfg_fo_proceed) begin
            run_state_q <= RUN_XFER;
            run_part_q <= dll_fo_split[run_src_q];
            fo_dll_rd_start[run_src_q] <= 1'b1;
          end
        end
        RUN_XFER: begin
          if (dll_fo_rd_done[run_src_q] && run_rd_busy_q[run_src_q]) run_rd_done_q <= 1'b1;
          if (run_abort) begin
            run_state_q <= RUN_IDLE;
            run_discard_q[run_src_q] <= (run_rd_busy_q[run_src_q] || fo_dll_rd_start[run_src_q]) &&
                !dll_fo_rd_done[run_src_q];
          end else if (run_xfer_end && run_part_q) begin
            // the read of a split path ends after its last link's range, and
            // the next read takes whichever range is then the oldest
            run_state_q <= RUN_IDLE;
          end else if (run_xfer_end) begin
            // the walk waits while the other path still has held tlps to send
            run_state_q <= run_xfer_owed[!run_src_q] ? RUN_IDLE : RUN_WALK;
            if (run_own_q) run_own_xfer_q[run_src_q] <= 1'b0;
          end
        end
        RUN_WALK: begin
          if (run_abort) begin
            run_state_q <= RUN_IDLE;
          end else if (run_walk_end) begin
            run_state_q <= RUN_END;
          end
        end
        RUN_END: begin
          run_state_q <= RUN_IDLE;
          run_own_pend_q[run_src_q] <= 1'b0;
          run_own_xfer_q[run_src_q] <= 1'b0;
          run_count_q <= run_count_q + 1'b1;
          fo_err_sp_evt[CS_FO_EVT_DONE] <= 1'b1;
          if (!run_own_q) begin
            fo_dll_purge[run_src_q] <= 1'b1;
            run_no_choice_q <= 1'b0;
          end
        end
        default: run_state_q <= RUN_IDLE;
      endcase

      // A path that dies keeping copies of its last link holds the oldest
      // TLPs, because a live path always sends the oldest range, so that
      // range goes to the front. A path that died in a transfer while its
      // own last link's range was behind the other path's keeps its place.
      for (s = 0; s < NP; s = s + 1) begin
        if (run_note_q[s] && run_settled[s] && run_behind_q[s]) run_extra_last_q <= s[0];
        if (run_note_q[s] && run_settled[s] && run_last_link[s] && !run_behind_q[s]) begin
          if (s == 0) begin
            run_ahead_q[{run_own_xfer_q[s], 1'b0}] <= 1'b1;
            run_ahead_q[{run_own_xfer_q[s], 1'b1}] <= 1'b1;
          end else begin
            run_ahead_q[{1'b0, run_own_xfer_q[s]}] <= 1'b0;
            run_ahead_q[{1'b1, run_own_xfer_q[s]}] <= 1'b0;
          end
        end
      end
    end
  end

  // a source moves onto a live path from a live or clean one, and the
  // failover run moves the sources of a dead path once its tlps are across
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_bind_q        <= {NS{1'b0}};
      fo_cfg_move_done <= 1'b0;
      for (s = 0; s < NS; s = s + 1) begin
        fo_state_q[s]  <= MV_IDLE;
        fo_settle_q[s] <= {SETTLE_W{1'b0}};
        fo_mark_q[s]   <= {CS_SEQ_W{1'b0}};
        fo_pend_q[s]   <= {CS_FO_PEND_W{1'b0}};
      end
    end else begin
      fo_cfg_move_done <= |fo_rebind;
      for (s = 0; s < NS; s = s + 1) begin
        if (run_xfer_end && !run_part_q && fo_upstream[s] && fo_bind_q[s] == run_src_q) begin
          fo_bind_q[s]  <= run_dst_q;
          fo_state_q[s] <= MV_IDLE;
        end else begin
          case (fo_state_q[s])
            MV_IDLE: begin
              if (fo_upstream[s] && fo_target[s] != fo_bind_q[s] && fo_can_move[s]) begin
                fo_state_q[s]  <= MV_STOP;
                fo_settle_q[s] <= SETTLE[SETTLE_W-1:0];
              end
            end
            MV_STOP: begin
              if (fo_target[s] == fo_bind_q[s] || !fo_can_move[s]) fo_state_q[s] <= MV_IDLE;
              else if (fo_settle_q[s] == {SETTLE_W{1'b0}}) begin
                fo_state_q[s] <= MV_COMMIT;
                fo_mark_q[s]  <= dll_fo_seq_next[fo_bind_q[s]*CS_SEQ_W+:CS_SEQ_W];
                fo_pend_q[s]  <= egr_fo_pend[fo_bind_q[s]*CS_FO_PEND_W+:CS_FO_PEND_W];
              end else fo_settle_q[s] <= fo_settle_q[s] - 1'b1;
            end
            MV_COMMIT: begin
              if (fo_target[s] == fo_bind_q[s] || !fo_can_move[s]) fo_state_q[s] <= MV_IDLE;
              else if (fo_committed[s]) begin
                fo_state_q[s] <= MV_WAIT;
                fo_mark_q[s]  <= dll_fo_seq_next[fo_bind_q[s]*CS_SEQ_W+:CS_SEQ_W];
              end
            end
            MV_WAIT: begin
              if (fo_target[s] == fo_bind_q[s] || !fo_can_move[s]) fo_state_q[s] <= MV_IDLE;
              else if (fo_rebind[s]) begin
                fo_bind_q[s]  <= fo_target[s];
                fo_state_q[s] <= MV_IDLE;
              end
            end
            default: fo_state_q[s] <= MV_IDLE;
          endcase
        end
      end
    end
  end

  // The holds leave from flops, because the data link layer's state reaches
  // them through the engine and they fan out over the crossbar. They follow
  // the state one cycle late, and SETTLE and RSV_SETTLE count that cycle. No
  // path is up out of reset, so every upstream source starts held.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NS; s = s + 1)
      fo_xb_hold[s*CS_NUM_CLS+:CS_NUM_CLS] <= {CS_NUM_CLS{s >= CS_PORT_DS0}};
    end else begin
      for (s = 0; s < NS; s = s + 1) begin
        fo_xb_hold[s*CS_NUM_CLS+CS_CLS_P]   <= fo_moving[s] || fo_dead[s];
        fo_xb_hold[s*CS_NUM_CLS+CS_CLS_NP]  <= fo_moving[s] || fo_dead[s] || fo_np_held[s];
        fo_xb_hold[s*CS_NUM_CLS+CS_CLS_CPL] <= fo_moving[s] || fo_dead[s];
      end
    end
  end

  // replay transfer and re-issued reads
  cs_fover_xfer #(
      .W (W),
      .CW(CW)
  ) u_xfer (
      .clk            (clk),
      .rst_n          (rst_n),
      .xfer_src       (run_src_q),
      .xfer_dst       (run_dst_q),
      .xfer_take      (run_state_q == RUN_XFER && !run_rd_done_q),
      .xfer_flush     (run_abort),
      .xfer_discard   (run_discard_q),
      .xfer_ri_sel    (run_state_q == RUN_WALK && run_rsv_wait_q == RSV_SETTLE[SETTLE_W-1:0]),
      .xfer_empty     (xfer_empty),
      .xfer_flushing  (xfer_flushing),
      .xfer_start     (|fo_dll_rd_start),
      .xfer_free      (free_fire),
      .xfer_free_pend (free_pend),
      .dll_fo_rd_valid(dll_fo_rd_valid),
      .dll_fo_rd_sop  (dll_fo_rd_sop),
      .dll_fo_rd_eop  (dll_fo_rd_eop),
      .dll_fo_rd_data (dll_fo_rd_data),
      .dll_fo_rd_cnt  (dll_fo_rd_cnt),
      .dll_fo_rd_bad  (dll_fo_rd_bad),
      .dll_fo_rd_lost (dll_fo_rd_lost),
      .fo_dll_rd_ready(fo_dll_rd_ready),
      .ri_valid       (ri_valid),
      .ri_hdr         (ri_hdr),
      .ri_ready       (ri_ready),
      .cred_fo_np_ok  (cred_fo_np_ok),
      .fo_egr_valid   (fo_egr_valid),
      .fo_egr_sop     (fo_egr_sop),
      .fo_egr_eop     (fo_egr_eop),
      .fo_egr_data    (fo_egr_data),
      .fo_egr_cnt     (fo_egr_cnt),
      .fo_egr_cls     (fo_egr_cls),
      .fo_egr_dcred   (fo_egr_dcred),
      .egr_fo_ready   (egr_fo_ready),
      .egr_fo_commit  (egr_fo_commit),
      .egr_fo_idle    (egr_fo_idle),
      .dll_fo_active  (dll_fo_active)
  );

  // tracker walk, re-issue and write-off
  cs_fover_walk u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .walk_run         (run_state_q == RUN_WALK && !run_abort),
      .walk_src         (run_src_q),
      .walk_dst         (run_dst_q),
      .walk_done        (walk_done),
      .fo_ort_walk_en   (fo_ort_walk_en),
      .fo_ort_walk_path (fo_ort_walk_path),
      .fo_ort_walk_ready(fo_ort_walk_ready),
      .ort_fo_walk_valid(ort_fo_walk_valid),
      .ort_fo_walk_idx  (ort_fo_walk_idx),
      .ort_fo_walk_hdr  (ort_fo_walk_hdr),
      .ort_fo_walk_kind (ort_fo_walk_kind),
      .ort_fo_walk_bad  (ort_fo_walk_bad),
      .ort_fo_walk_rem  (ort_fo_walk_rem),
      .ort_fo_walk_idle (ort_fo_walk_idle),
      .fo_ort_rw_valid  (fo_ort_rw_valid),
      .fo_ort_rw_idx    (fo_ort_rw_idx),
      .fo_ort_rw_path   (fo_ort_rw_path),
      .fo_ort_cp_valid  (fo_ort_cp_valid),
      .fo_ort_cp_idx    (fo_ort_cp_idx),
      .fo_ort_chk_idx   (fo_ort_chk_idx),
      .ort_fo_chk_live  (ort_fo_chk_live),
      .ort_fo_chk_rem   (ort_fo_chk_rem),
      .ri_valid         (ri_valid),
      .ri_hdr           (ri_hdr),
      .ri_ready         (ri_ready),
      .fo_cont_wo_valid (fo_cont_wo_valid),
      .fo_cont_wo_port  (fo_cont_wo_port),
      .fo_cont_wo_hdr   (fo_cont_wo_hdr),
      .fo_cont_wo_rem   (fo_cont_wo_rem),
      .fo_cont_wo_bad   (fo_cont_wo_bad),
      .cont_fo_wo_ready (cont_fo_wo_ready)
  );

  // status
  assign fo_cfg_status[CS_FO_STS_BUSY_BIT] = run_busy || (|fo_moving) || (|run_own_pend_q) || (|run_xfered_q);
  assign fo_cfg_status[CS_FO_STS_WAIT_BIT] = run_state_q == RUN_WAIT;
  assign fo_cfg_status[CS_FO_STS_UP_LSB+:NP] = dll_fo_active;
  assign fo_cfg_status[CS_FO_STS_DEAD_LSB+:NP] = run_holds;
  assign fo_cfg_status[CS_FO_STS_UNANSWERED_LSB+:NP] = run_unanswered_q;
  assign fo_cfg_status[CS_FO_STS_SKIP_LSB+:CS_FO_STS_SKIP_W] = run_skip_count_q;
  assign fo_cfg_status[CS_FO_STS_COUNT_LSB+:CS_FO_STS_COUNT_W] = run_count_q;
  assign fo_xb_bind = fo_bind_q;
  assign fo_cfg_bind = fo_bind_q;
  generate
    for (g = 0; g < NS; g = g + 1) begin : g_held
      assign fo_cfg_held[g] = fo_xb_hold[g*CS_NUM_CLS+CS_CLS_NP];
    end
  endgenerate
  assign fo_cfg_move_busy = |fo_moving;

endmodule
