module gw_rob
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // allocation in R1
    output logic     [   ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0]                o_pre_valid,
    output logic     [   ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0][ROB_ROW_W-1:0] o_pre_row,
    input  r1_slot_t [RENAME_WIDTH-1:0]                                        i_r1,
    input  seq_t     [ NUM_THREADS-1:0]                                        i_seq_next,

    // entry write in DS
    input ds_slot_t [RENAME_WIDTH-1:0] i_ds,

    // completion
    input logic       [     NUM_PORTS-1:0] i_cmp_valid,
    input complete_t  [     NUM_PORTS-1:0] i_cmp,
    input logic       [      NUM_LATE-1:0] i_late_valid,
    input late_t      [      NUM_LATE-1:0] i_late,
    input miss_mark_t [NUM_LOAD_PORTS-1:0] i_miss,

    // commit
    output commit_t   [COMMIT_WIDTH-1:0] o_commit,
    output trap_req_t [ NUM_THREADS-1:0] o_trap_req,
    output logic      [ NUM_THREADS-1:0] o_head_missed,
    output logic      [ NUM_THREADS-1:0] o_head_valid,
    output seq_t      [ NUM_THREADS-1:0] o_head_seq,
    output ftag_t     [ NUM_THREADS-1:0] o_head_ftag,

    // recovery
    input flush_ctl_t [NUM_THREADS-1:0] i_flush,
    input logic       [NUM_THREADS-1:0] i_flush_pend
);

  localparam int NUM_REPORTS = NUM_PORTS + NUM_LATE;

  typedef logic [ROB_ROW_W-1:0] row_t;
  typedef logic [ROB_BANK_W-1:0] bank_t;

  typedef struct packed {
    row_t  row;
    bank_t bank;
  } rob_pos_t;

  typedef struct packed {
    logic  dst_valid;
    logic  dst_fp;
    areg_t dst_areg;
    preg_t dst_preg;
    preg_t old_preg;
    logic  is_load;
    logic  is_store;
  } rob_dst_t;

  typedef struct packed {
    ftag_t              ftag;
    logic [CAUSE_W-1:0] cause;
    row_t               link;
    rob_dst_t           dst;
  } fields_t;

  typedef struct packed {
    thread_t            owner;
    seq_t               seq;
    ftag_t              ftag;
    logic [CAUSE_W-1:0] cause;
    row_t               link;
    rob_dst_t           dst;
  } entry_data_t;

  typedef struct packed {
    ftag_t    ftag;
    rob_dst_t dst;
  } commit_read_t;

  // completion report from either kind of bus
  typedef struct packed {
    logic               valid;
    thread_t            thread;
    rob_idx_t           rob;
    seq_t               seq;
    logic               exc;
    logic [CAUSE_W-1:0] cause;
  } report_t;

  // entry state
  logic         [    ROB_ENTRIES-1:0]                         valid_r;
  logic         [    ROB_ENTRIES-1:0]                         valid_nxt;
  logic         [    ROB_ENTRIES-1:0]                         complete_r;
  logic         [    ROB_ENTRIES-1:0]                         complete_nxt;
  logic         [    ROB_ENTRIES-1:0]                         exc_r;
  logic         [    ROB_ENTRIES-1:0]                         exc_nxt;
  logic         [    ROB_ENTRIES-1:0]                         missed_r;
  logic         [    ROB_ENTRIES-1:0]                         missed_nxt;
  logic         [    ROB_ENTRIES-1:0]                         released;
  logic         [    ROB_ENTRIES-1:0]                         kept;
  fields_t                                                    fields_r      [ROB_ENTRIES];

  // Owner and sequence number are kept out of fields_r because every flush reads them for all
  // entries. Yosys merges such reads into one wide port and rounds the array up to 256 words.
  thread_t      [    ROB_ENTRIES-1:0]                         owner_r;
  seq_t         [    ROB_ENTRIES-1:0]                         seq_r;

  // whole entries, read only by the bound checkers and the formal harness
  /* verilator lint_off UNUSEDSIGNAL */
  entry_data_t                                                entry_view    [ROB_ENTRIES];
  /* verilator lint_on UNUSEDSIGNAL */

  // chains
  seq_t         [    NUM_THREADS-1:0]                         head_seq_r;
  seq_t         [    NUM_THREADS-1:0]                         head_seq_nxt;
  row_t         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] head_r;
  row_t         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] head_nxt;
  row_t         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] tail_r;
  row_t         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] tail_nxt;
  row_t         [NUM_CHECKPOINTS-1:0][         ROB_BANKS-1:0] ckpt_tail_r;
  row_t         [NUM_CHECKPOINTS-1:0][         ROB_BANKS-1:0] ckpt_tail_nxt;

  // pre-selected rows
  logic         [      ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0] pre_valid_r;
  logic         [      ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0] pre_valid_nxt;
  row_t         [      ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0] pre_row_r;
  row_t         [      ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0] pre_row_nxt;

  // apply stage
  commit_t      [   COMMIT_WIDTH-1:0]                         commit_r;
  commit_t      [   COMMIT_WIDTH-1:0]                         commit_nxt;

  // head reads
  seq_t         [    NUM_THREADS-1:0]                         live;
  rob_idx_t     [    NUM_THREADS-1:0][         ROB_BANKS-1:0] head_idx;
  logic         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] head_complete;
  logic         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] head_exc;
  seq_t         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] head_gap;
  logic         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] chain_live;
  rob_idx_t     [    NUM_THREADS-1:0]                         oldest_idx;

  // decide stage
  logic         [   COMMIT_WIDTH-1:0]                         take_valid;
  thread_t      [   COMMIT_WIDTH-1:0]                         take_thread;
  logic         [   COMMIT_WIDTH-1:0][        SLOT_IDX_W-1:0] take_offset;
  logic         [    NUM_THREADS-1:0][        SLOT_CNT_W-1:0] take_count;
  logic         [    NUM_THREADS-1:0]                         trap;
  rob_idx_t     [   COMMIT_WIDTH-1:0]                         take_idx;
  commit_read_t [      ROB_BANKS-1:0][                   1:0] bank_read;
  logic         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] take_here;
  logic         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] live_after;

  // appends from R1
  logic         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] append;
  row_t         [    NUM_THREADS-1:0][         ROB_BANKS-1:0] append_row;
  row_t         [   RENAME_WIDTH-1:0][         ROB_BANKS-1:0] snap_tail;

  // entry matching
  rob_pos_t     [   RENAME_WIDTH-1:0]                         r1_pos;
  report_t      [    NUM_REPORTS-1:0]                         report;
  logic         [    NUM_REPORTS-1:0]                         report_hit;
  logic         [ NUM_LOAD_PORTS-1:0]                         miss_hit;
  logic         [   RENAME_WIDTH-1:0]                         ds_hit;

  always_comb begin
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      entry_view[e].owner = owner_r[e];
      entry_view[e].seq   = seq_r[e];
      entry_view[e].ftag  = fields_r[e].ftag;
      entry_view[e].cause = fields_r[e].cause;
      entry_view[e].link  = fields_r[e].link;
      entry_view[e].dst   = fields_r[e].dst;
    end
  end

  function automatic rob_idx_t entry_idx(row_t row, bank_t bank);
    return {row, bank};
  endfunction

  // distance from a sequence number to the next one in a bank
  function automatic seq_t bank_gap(bank_t bank, bank_t from);
    bank_t gap;
    gap = bank - from;
    return seq_t'(gap);
  endfunction

  // entry holds this micro-op
  function automatic logic holds(rob_idx_t idx, thread_t thread, seq_t seq);
    if (int'(idx) >= ROB_ENTRIES) return 1'b0;
    return valid_r[idx] && owner_r[idx] == thread && seq_r[idx] == seq;
  endfunction

  // head reads
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      live[t] = i_seq_next[t] - head_seq_r[t];
      for (int b = 0; b < ROB_BANKS; b++) begin
        head_idx[t][b]      = entry_idx(head_r[t][b], bank_t'(b));
        head_complete[t][b] = complete_r[head_idx[t][b]];
        head_exc[t][b]      = exc_r[head_idx[t][b]];
        head_gap[t][b]      = bank_gap(bank_t'(b), bank_t'(head_seq_r[t]));
        chain_live[t][b]    = live[t] > head_gap[t][b];
      end
      oldest_idx[t] = head_idx[t][bank_t'(head_seq_r[t])];
    end
  end

  gw_rob_commit u_commit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_head_seq     (head_seq_r),
      .i_seq_next     (i_seq_next),
      .i_head_complete(head_complete),
      .i_head_exc     (head_exc),
      .i_flush_pend   (i_flush_pend),
      .o_take_valid   (take_valid),
      .o_take_thread  (take_thread),
      .o_take_offset  (take_offset),
      .o_take_count   (take_count),
      .o_trap         (trap)
  );

  // head status outputs
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_idx_t idx;
      idx = oldest_idx[t];
      o_head_valid[t] = live[t] != '0;
      o_head_seq[t] = head_seq_r[t];
      o_head_ftag[t] = fields_r[idx].ftag;
      o_head_missed[t] = o_head_valid[t] && missed_r[idx] && fields_r[idx].dst.is_load &&
          !complete_r[idx];
      o_trap_req[t].valid = trap[t];
      o_trap_req[t].seq = head_seq_r[t];
      o_trap_req[t].ftag = fields_r[idx].ftag;
      o_trap_req[t].cause = fields_r[idx].cause;
    end
  end

  // commit reads, two per bank
  // The slots of one thread have consecutive sequence numbers, so each bank is read at most once
  // per committing thread. Every bank gets one port for each of the two threads, read inside the
  // bank, instead of a read over all entries per slot.
  always_comb begin
    thread_t other_thread;
    other_thread = take_thread[0];
    for (int j = COMMIT_WIDTH - 1; j > 0; j--) begin
      if (take_valid[j] && take_thread[j] != take_thread[0]) other_thread = take_thread[j];
    end

    for (int b = 0; b < ROB_BANKS; b++) begin
      rob_idx_t first_idx;
      rob_idx_t other_idx;
      first_idx = entry_idx(head_r[take_thread[0]][b], bank_t'(b));
      other_idx = entry_idx(head_r[other_thread][b], bank_t'(b));
      bank_read[b][0].ftag = fields_r[first_idx].ftag;
      bank_read[b][0].dst = fields_r[first_idx].dst;
      bank_read[b][1].ftag = fields_r[other_idx].ftag;
      bank_read[b][1].dst = fields_r[other_idx].dst;
    end
  end

  // commit slots
  always_comb begin
    take_here = '0;
    for (int j = 0; j < COMMIT_WIDTH; j++) begin
      seq_t         seq;
      bank_t        bank;
      rob_idx_t     idx;
      commit_read_t read;
      seq                     = head_seq_r[take_thread[j]] + seq_t'(take_offset[j]);
      bank                    = bank_t'(seq);
      idx                     = entry_idx(head_r[take_thread[j]][bank], bank);
      take_idx[j]             = idx;
      read                    = bank_read[bank][take_thread[j]!=take_thread[0]];

      commit_nxt[j].valid     = take_valid[j];
      commit_nxt[j].thread    = take_thread[j];
      commit_nxt[j].seq       = seq;
      commit_nxt[j].rob       = idx;
      commit_nxt[j].ftag      = read.ftag;
      commit_nxt[j].dst_valid = read.dst.dst_valid;
      commit_nxt[j].dst_fp    = read.dst.dst_fp;
      commit_nxt[j].dst_areg  = read.dst.dst_areg;
      commit_nxt[j].dst_preg  = read.dst.dst_preg;
      commit_nxt[j].old_preg  = read.dst.old_preg;
      commit_nxt[j].is_load   = read.dst.is_load;
      commit_nxt[j].is_store  = read.dst.is_store;

      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int b = 0; b < ROB_BANKS; b++) begin
          if (take_valid[j] && take_thread[j] == thread_t'(t) && bank == bank_t'(b)) begin
            take_here[t][b] = 1'b1;
          end
        end
      end
    end
  end

  // chain emptiness after this cycle's commits
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      seq_t left;
      head_seq_nxt[t] = head_seq_r[t] + seq_t'(take_count[t]);
      left            = i_seq_next[t] - head_seq_nxt[t];
      for (int b = 0; b < ROB_BANKS; b++) begin
        live_after[t][b] = left > bank_gap(bank_t'(b), bank_t'(head_seq_nxt[t]));
      end
    end
  end

  // appends from R1
  always_comb begin
    for (int i = 0; i < RENAME_WIDTH; i++) r1_pos[i] = i_r1[i].rob;
    append     = '0;
    append_row = '0;
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int b = 0; b < ROB_BANKS; b++) begin
          if (i_r1[i].valid && i_r1[i].thread == thread_t'(t) && r1_pos[i].bank == bank_t'(b)) begin
            append[t][b]     = 1'b1;
            append_row[t][b] = r1_pos[i].row;
          end
        end
      end
    end
  end

  // heads and tails
  // an append writes the head when this cycle's commits leave the chain empty, so the commit of a
  // tail never has to follow a link written in the same cycle
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic restore;
      restore = i_flush[t].valid && !i_flush[t].full;
      for (int b = 0; b < ROB_BANKS; b++) begin
        if (append[t][b] && !live_after[t][b]) head_nxt[t][b] = append_row[t][b];
        else if (take_here[t][b]) head_nxt[t][b] = fields_r[head_idx[t][b]].link;
        else head_nxt[t][b] = head_r[t][b];

        if (append[t][b]) tail_nxt[t][b] = append_row[t][b];
        else if (restore) tail_nxt[t][b] = ckpt_tail_r[i_flush[t].ckpt][b];
        else tail_nxt[t][b] = tail_r[t][b];
      end
    end
  end

  // checkpoint tails, as they stand right after the branch
  always_comb begin
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      for (int b = 0; b < ROB_BANKS; b++) begin
        snap_tail[i][b] = tail_r[i_r1[i].thread][b];
        for (int j = 0; j <= i; j++) begin
          if (i_r1[j].valid && i_r1[j].thread == i_r1[i].thread &&
              r1_pos[j].bank == bank_t'(b)) begin
            snap_tail[i][b] = r1_pos[j].row;
          end
        end
      end
    end

    ckpt_tail_nxt = ckpt_tail_r;
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      for (int i = 0; i < RENAME_WIDTH; i++) begin
        if (i_r1[i].valid && i_r1[i].takes_ckpt && i_r1[i].ckpt == ckpt_idx_t'(k)) begin
          ckpt_tail_nxt[k] = snap_tail[i];
        end
      end
    end
  end

  // report matching
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      report[p].valid  = i_cmp_valid[p];
      report[p].thread = i_cmp[p].thread;
      report[p].rob    = i_cmp[p].rob;
      report[p].seq    = i_cmp[p].seq;
      report[p].exc    = i_cmp[p].exc;
      report[p].cause  = i_cmp[p].cause;
    end
    for (int l = 0; l < NUM_LATE; l++) begin
      report[NUM_PORTS+l].valid  = i_late_valid[l];
      report[NUM_PORTS+l].thread = i_late[l].thread;
      report[NUM_PORTS+l].rob    = i_late[l].rob;
      report[NUM_PORTS+l].seq    = i_late[l].seq;
      report[NUM_PORTS+l].exc    = i_late[l].exc;
      report[NUM_PORTS+l].cause  = i_late[l].cause;
    end
    for (int r = 0; r < NUM_REPORTS; r++) begin
      report_hit[r] = report[r].valid && holds(report[r].rob, report[r].thread, report[r].seq);
    end
    for (int q = 0; q < NUM_LOAD_PORTS; q++) begin
      miss_hit[q] = i_miss[q].valid && holds(i_miss[q].rob, i_miss[q].thread, i_miss[q].seq);
    end
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      ds_hit[i] = i_ds[i].valid;
    end
  end

  // entries released by commit or recovery
  always_comb begin
    released = '0;
    for (int j = 0; j < COMMIT_WIDTH; j++) begin
      if (take_valid[j]) released[take_idx[j]] = 1'b1;
    end
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      thread_t owner;
      owner = owner_r[e];
      if (valid_r[e] && i_flush[owner].valid && (i_flush[owner].full || seq_younger(
              seq_r[e], i_flush[owner].seq
          ))) begin
        released[e] = 1'b1;
      end
    end
    kept = valid_r & ~released;
  end

  // entry control bits, written in the same order as the entry data
  always_comb begin
    valid_nxt    = kept;
    complete_nxt = complete_r;
    exc_nxt      = exc_r;
    missed_nxt   = missed_r;

    // missed loads
    for (int q = 0; q < NUM_LOAD_PORTS; q++) begin
      if (miss_hit[q]) missed_nxt[i_miss[q].rob] = 1'b1;
    end

    // decode exceptions
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      if (ds_hit[i] && i_ds[i].exc) begin
        complete_nxt[i_ds[i].rob] = 1'b1;
        exc_nxt[i_ds[i].rob]      = 1'b1;
      end
    end

    // completion, lowest report first
    for (int r = NUM_REPORTS - 1; r >= 0; r--) begin
      if (report_hit[r]) begin
        complete_nxt[report[r].rob] = 1'b1;
        exc_nxt[report[r].rob]      = report[r].exc;
        missed_nxt[report[r].rob]   = 1'b0;
      end
    end

    // claim at the end of R1
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      if (i_r1[i].valid) begin
        valid_nxt[i_r1[i].rob]    = 1'b1;
        complete_nxt[i_r1[i].rob] = 1'b0;
        exc_nxt[i_r1[i].rob]      = 1'b0;
        missed_nxt[i_r1[i].rob]   = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      complete_r <= '0;
      exc_r      <= '0;
      missed_r   <= '0;
    end else begin
      valid_r    <= valid_nxt;
      complete_r <= complete_nxt;
      exc_r      <= exc_nxt;
      missed_r   <= missed_nxt;
    end
  end

  // entry data, later writes to an entry win
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      if (ds_hit[i]) begin
        fields_r[i_ds[i].rob].dst.old_preg <= i_ds[i].old_preg;
        if (i_ds[i].exc) fields_r[i_ds[i].rob].cause <= i_ds[i].cause;
      end
    end

    for (int r = NUM_REPORTS - 1; r >= 0; r--) begin
      if (report_hit[r] && report[r].exc) fields_r[report[r].rob].cause <= report[r].cause;
    end

    // link from a chain tail
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int b = 0; b < ROB_BANKS; b++) begin
        if (append[t][b] && live_after[t][b]) begin
          fields_r[entry_idx(tail_r[t][b], bank_t'(b))].link <= append_row[t][b];
        end
      end
    end

    // claim at the end of R1
    // destination fields are known in R1, so DS only adds the old register
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      if (i_r1[i].valid) begin
        owner_r[i_r1[i].rob] <= i_r1[i].thread;
        seq_r[i_r1[i].rob] <= i_r1[i].seq;
        fields_r[i_r1[i].rob].ftag <= i_r1[i].uop.ftag;
        fields_r[i_r1[i].rob].dst.dst_valid <= i_r1[i].int_dst || i_r1[i].fp_dst;
        fields_r[i_r1[i].rob].dst.dst_fp <= i_r1[i].fp_dst;
        fields_r[i_r1[i].rob].dst.dst_areg  <=
            (i_r1[i].int_dst || i_r1[i].fp_dst) ? i_r1[i].uop.dst.areg : '0;
        fields_r[i_r1[i].rob].dst.dst_preg <= (i_r1[i].int_dst || i_r1[i].fp_dst) ? i_r1[i].preg : '0;
        fields_r[i_r1[i].rob].dst.is_load <= i_r1[i].is_load;
        fields_r[i_r1[i].rob].dst.is_store <= i_r1[i].is_store;
      end
    end
  end

  // row pre-selection
  // Rows are searched among the entries left after this cycle's commits and kills that are not on
  // offer now, so the search does not wait for R1. An offer that R1 leaves stays on offer, and only
  // the check of the two offers against the claims follows the R1 slots.
  always_comb begin
    for (int b = 0; b < ROB_BANKS; b++) begin
      logic [          ROB_ROWS-1:0] free;
      logic [ROB_BANK_PRESELECT-1:0] stays;
      logic                          found;
      row_t                          low_row;
      row_t                          high_row;

      for (int r = 0; r < ROB_ROWS; r++) free[r] = !kept[entry_idx(row_t'(r), bank_t'(b))];
      for (int k = 0; k < ROB_BANK_PRESELECT; k++) begin
        if (pre_valid_r[b][k]) free[pre_row_r[b][k]] = 1'b0;
      end

      found    = |free;
      low_row  = '0;
      high_row = '0;
      for (int r = ROB_ROWS - 1; r >= 0; r--) begin
        if (free[r]) low_row = row_t'(r);
      end
      for (int r = 0; r < ROB_ROWS; r++) begin
        if (free[r]) high_row = row_t'(r);
      end

      // offers not claimed in R1
      for (int k = 0; k < ROB_BANK_PRESELECT; k++) begin
        stays[k] = pre_valid_r[b][k];
        for (int i = 0; i < RENAME_WIDTH; i++) begin
          if (i_r1[i].valid && r1_pos[i].bank == bank_t'(b) && r1_pos[i].row == pre_row_r[b][k]) begin
            stays[k] = 1'b0;
          end
        end
      end

      if (stays[0] && stays[1]) begin
        pre_valid_nxt[b] = pre_valid_r[b];
        pre_row_nxt[b]   = pre_row_r[b];
      end else if (stays[0] || stays[1]) begin
        pre_valid_nxt[b][0] = 1'b1;
        pre_row_nxt[b][0]   = stays[0] ? pre_row_r[b][0] : pre_row_r[b][1];
        pre_valid_nxt[b][1] = found;
        pre_row_nxt[b][1]   = low_row;
      end else begin
        pre_valid_nxt[b][0] = found;
        pre_row_nxt[b][0]   = low_row;
        pre_valid_nxt[b][1] = found && (high_row != low_row);
        pre_row_nxt[b][1]   = high_row;
      end
    end
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_seq_r  <= '0;
      head_r      <= '0;
      tail_r      <= '0;
      ckpt_tail_r <= '0;
      commit_r    <= '0;
      for (int b = 0; b < ROB_BANKS; b++) begin
        pre_valid_r[b]  <= '1;
        pre_row_r[b][0] <= '0;
        pre_row_r[b][1] <= row_t'(ROB_ROWS - 1);
      end
    end else begin
      head_seq_r  <= head_seq_nxt;
      head_r      <= head_nxt;
      tail_r      <= tail_nxt;
      ckpt_tail_r <= ckpt_tail_nxt;
      commit_r    <= commit_nxt;
      pre_valid_r <= pre_valid_nxt;
      pre_row_r   <= pre_row_nxt;
    end
  end

  assign o_pre_valid = pre_valid_r;
  assign o_pre_row   = pre_row_r;
  assign o_commit    = commit_r;

`ifndef SYNTHESIS
  // a valid DS slot never lost its entry, so DS writes need no ownership check
  for (genvar i = 0; i < RENAME_WIDTH; i++) begin : g_ds_checks
    a_ds_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ds[i].valid |-> holds(
        i_ds[i].rob, i_ds[i].thread, i_ds[i].seq
    ));
  end

  for (genvar i = 0; i < RENAME_WIDTH; i++) begin : g_claim_checks
    a_claim_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r1[i].valid |-> int'(i_r1[i].rob) < ROB_ENTRIES && !valid_r[i_r1[i].rob]);
    a_claim_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r1[i].valid |-> r1_pos[i].bank == bank_t'(i_r1[i].seq));
    a_claim_preselected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r1[i].valid |->
        (pre_valid_r[r1_pos[i].bank][0] &&
         pre_row_r[r1_pos[i].bank][0] == r1_pos[i].row) ||
        (pre_valid_r[r1_pos[i].bank][1] &&
         pre_row_r[r1_pos[i].bank][1] == r1_pos[i].row));
    a_claim_at_seq_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r1[i].valid |-> i_r1[i].seq - i_seq_next[i_r1[i].thread] < seq_t'(RENAME_WIDTH));
    for (genvar j = i + 1; j < RENAME_WIDTH; j++) begin : g_pair
      a_claim_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_r1[i].valid && i_r1[j].valid |-> i_r1[i].rob != i_r1[j].rob);
      a_append_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_r1[i].valid && i_r1[j].valid && i_r1[i].thread == i_r1[j].thread |->
          r1_pos[i].bank != r1_pos[j].bank);
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_checks
    a_live_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(live[t]) <= ROB_ENTRIES);
    a_no_append_in_flush :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush[t].valid |-> append[t] == '0);
    a_full_flush_empties :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush[t].valid && i_flush[t].full |=> i_seq_next[t] == head_seq_r[t]);
    a_trap_not_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trap_req[t].valid |-> !i_flush_pend[t]);
    for (genvar b = 0; b < ROB_BANKS; b++) begin : g_bank
      // an empty chain's head holds the stale link of its last entry
      a_chain_rows :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!chain_live[t][b] || int'(head_r[t][b]) < ROB_ROWS) && int'(tail_r[t][b]) < ROB_ROWS);
      a_head_holds_oldest :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chain_live[t][b] |->
          valid_r[head_idx[t][b]] && owner_r[head_idx[t][b]] == thread_t'(t) &&
          seq_r[head_idx[t][b]] == head_seq_r[t] + head_gap[t][b]);
    end
  end

  for (genvar j = 0; j < COMMIT_WIDTH; j++) begin : g_commit_checks
    a_commit_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_valid[j] |->
        valid_r[take_idx[j]] && owner_r[take_idx[j]] == take_thread[j] &&
        seq_r[take_idx[j]] == commit_nxt[j].seq && complete_r[take_idx[j]] &&
        !exc_r[take_idx[j]]);
  end

  for (genvar b = 0; b < ROB_BANKS; b++) begin : g_bank_checks
    a_pre_rows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(pre_row_r[b][0]) < ROB_ROWS && int'(pre_row_r[b][1]) < ROB_ROWS);
    for (genvar k = 0; k < NUM_CHECKPOINTS; k++) begin : g_ckpt
      a_ckpt_rows :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ckpt_tail_r[k][b]) < ROB_ROWS);
    end
    a_pre_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pre_valid_r[b][1] |-> pre_valid_r[b][0] && pre_row_r[b][0] != pre_row_r[b][1]);
    a_pre_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pre_valid_r[b][0] |-> !valid_r[{
      pre_row_r[b][0], bank_t'(b)
    }]);
  end
`endif

endmodule
