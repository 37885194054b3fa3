package gw_rob_ref_pkg;
  import gw_pkg::*;

  localparam int SEQ_SPAN = 2 ** SEQ_W;

  typedef gw_tb_random_pkg::tb_random rob_random;

  typedef struct {
    bit                 valid;
    int                 thread;
    seq_t               seq;
    ftag_t              ftag;
    bit                 dst_valid;
    bit                 dst_fp;
    areg_t              dst_areg;
    preg_t              dst_preg;
    preg_t              old_preg;
    bit                 is_load;
    bit                 is_store;
    bit                 complete;
    bit                 exc;
    logic [CAUSE_W-1:0] cause;
    bit                 missed;
  } rob_entry_t;

  typedef struct {
    int   thread;
    seq_t seq;
  } pick_t;

  function automatic int entry_bank(int index);
    return index % ROB_BANKS;
  endfunction

  function automatic int entry_row(int index);
    return index / ROB_BANKS;
  endfunction

  function automatic int entry_index(int row, int bank);
    return row * ROB_BANKS + bank;
  endfunction

  // reorder buffer as the documents give it, kept by sequence number rather than by chains
  class rob_model;
    rob_entry_t entry[ROB_ENTRIES];
    seq_t head[NUM_THREADS];
    seq_t next[NUM_THREADS];
    int at[NUM_THREADS][SEQ_SPAN];
    int rr;
    commit_t apply[COMMIT_WIDTH];

    // offer in force, and the rule the next one must keep
    bit offer_valid[ROB_BANKS][ROB_BANK_PRESELECT];
    int offer_row[ROB_BANKS][ROB_BANK_PRESELECT];
    bit rule_set;
    int keep_row[ROB_BANKS][$];
    int fill_count[ROB_BANKS];
    int fill_low[ROB_BANKS];
    int fill_high[ROB_BANKS];
    int freed_cycle[ROB_ENTRIES];

    function new();
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < ROB_ENTRIES; i++) begin
        entry[i] = '{default: 0};
        freed_cycle[i] = -10;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        head[t] = '0;
        next[t] = '0;
      end
      rr = 0;
      for (int c = 0; c < COMMIT_WIDTH; c++) apply[c] = '0;
      for (int b = 0; b < ROB_BANKS; b++) begin
        for (int k = 0; k < ROB_BANK_PRESELECT; k++) begin
          offer_valid[b][k] = 1'b0;
          offer_row[b][k] = 0;
        end
        keep_row[b].delete();
        fill_count[b] = 0;
        fill_low[b] = 0;
        fill_high[b] = 0;
      end
      rule_set = 1'b0;
    endfunction

    function int live(int t);
      return int'(seq_t'(next[t] - head[t]));
    endfunction

    function int entry_of(int t, seq_t seq);
      return at[t][int'(seq)];
    endfunction

    // live sequence numbers of a thread that fall in a bank
    function int bank_live(int t, int bank);
      int n;
      n = 0;
      for (int i = 0; i < live(t); i++) if (int'(seq_t'(head[t] + seq_t'(i))) % ROB_BANKS == bank) n++;
      return n;
    endfunction

    function int ready_prefix(int t);
      int n;
      n = 0;
      while (n < COMMIT_WIDTH && n < live(t)) begin
        rob_entry_t e;
        e = entry[entry_of(t, seq_t'(head[t] + seq_t'(n)))];
        if (!e.complete || e.exc) break;
        n++;
      end
      return n;
    endfunction

    function void decide(input logic [NUM_THREADS-1:0] pend, output pick_t picks[$], output int first,
                         output int eligible);
      int taken;
      picks = {};
      first = -1;
      eligible = 0;
      taken = 0;
      for (int k = 0; k < NUM_THREADS; k++) begin
        int t;
        int n;
        t = (rr + k) % NUM_THREADS;
        n = ready_prefix(t);
        if (pend[t] || n == 0) continue;
        eligible++;
        if (taken == 2) continue;
        if (taken == 0) first = t;
        if (n > COMMIT_WIDTH - picks.size()) n = COMMIT_WIDTH - picks.size();
        for (int i = 0; i < n; i++) picks.push_back('{t, seq_t'(head[t] + seq_t'(i))});
        taken++;
      end
    endfunction

    function trap_req_t trap_of(int t, logic pend);
      trap_req_t req;
      rob_entry_t e;
      req = '0;
      if (live(t) == 0 || pend) return req;
      e = entry[entry_of(t, head[t])];
      if (!e.complete || !e.exc) return req;
      req.valid = 1'b1;
      req.seq = head[t];
      req.ftag = e.ftag;
      req.cause = e.cause;
      return req;
    endfunction

    function bit trap_candidate(int t);
      rob_entry_t e;
      if (live(t) == 0) return 1'b0;
      e = entry[entry_of(t, head[t])];
      return e.complete && e.exc;
    endfunction

    function bit head_missed(int t);
      rob_entry_t e;
      if (live(t) == 0) return 1'b0;
      e = entry[entry_of(t, head[t])];
      return e.is_load && e.missed && !e.complete;
    endfunction

    function ftag_t head_ftag(int t);
      return entry[entry_of(t, head[t])].ftag;
    endfunction

    function bit holds(int index, int t, seq_t seq);
      return entry[index].valid && entry[index].thread == t && entry[index].seq == seq;
    endfunction

    // A legal offer is adopted, because the documents leave open which of the lowest and highest
    // free rows fills which place.
    function string check_offer(logic [ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0] valid,
                                logic [ROB_BANKS-1:0][ROB_BANK_PRESELECT-1:0][ROB_ROW_W-1:0] row);
      string text;
      text = "";
      for (int b = 0; b < ROB_BANKS; b++) begin
        string bank_text;
        int count;
        bank_text = "";
        count = 0;
        for (int k = 0; k < ROB_BANK_PRESELECT; k++) begin
          if (valid[b][k] !== 1'b1 && valid[b][k] !== 1'b0) bank_text = {bank_text, $sformatf(" place %0d valid unknown", k)};
          if (valid[b][k] === 1'b1) count++;
        end
        if (valid[b][1] === 1'b1 && valid[b][0] !== 1'b1) bank_text = {bank_text, " place 1 valid without place 0"};
        for (int k = 0; k < count && bank_text == ""; k++) begin
          int r;
          r = int'(row[b][k]);
          if ($isunknown(row[b][k]) || r >= ROB_ROWS) bank_text = {bank_text, $sformatf(" row %0d out of range", r)};
          else if (entry[entry_index(r, b)].valid) bank_text = {bank_text, $sformatf(" row %0d is in use", r)};
        end
        if (bank_text == "" && count == 2 && row[b][0] == row[b][1])
          bank_text = {bank_text, $sformatf(" row %0d offered twice", row[b][0])};
        if (bank_text == "" && rule_set) begin
          int want;
          want = keep_row[b].size() + fill_count[b];
          if (count != want) bank_text = {bank_text, $sformatf(" %0d rows offered, %0d expected", count, want)};
          for (int k = 0; k < count && bank_text == ""; k++) begin
            int r;
            r = int'(row[b][k]);
            if (k < keep_row[b].size()) begin
              if (r != keep_row[b][k])
                bank_text = {bank_text, $sformatf(" place %0d row %0d, unclaimed row %0d expected", k, r, keep_row[b][k])};
            end else if (r != fill_low[b] && r != fill_high[b]) begin
              bank_text = {
                bank_text,
                $sformatf(" place %0d row %0d, lowest %0d or highest %0d expected", k, r, fill_low[b], fill_high[b])
              };
            end
          end
        end
        if (bank_text == "") begin
          for (int k = 0; k < ROB_BANK_PRESELECT; k++) begin
            offer_valid[b][k] = k < count;
            offer_row[b][k] = k < count ? int'(row[b][k]) : 0;
          end
        end else begin
          text = {text, $sformatf(" bank %0d:%s", b, bank_text)};
          for (int k = 0; k < ROB_BANK_PRESELECT; k++) begin
            offer_valid[b][k] = 1'b0;
            offer_row[b][k] = 0;
          end
          if (rule_set) begin
            int k;
            k = 0;
            foreach (keep_row[b][i]) begin
              offer_valid[b][k] = 1'b1;
              offer_row[b][k] = keep_row[b][i];
              k++;
            end
            if (fill_count[b] > 0) begin
              offer_valid[b][k] = 1'b1;
              offer_row[b][k] = fill_low[b];
              k++;
            end
            if (fill_count[b] > 1) begin
              offer_valid[b][k] = 1'b1;
              offer_row[b][k] = fill_high[b];
            end
          end
        end
      end
      return text;
    endfunction

    // end of cycle
    function void update(longint cycle, logic [NUM_THREADS-1:0] pend, flush_ctl_t [NUM_THREADS-1:0] flush,
                         r1_slot_t [RENAME_WIDTH-1:0] r1, ds_slot_t [RENAME_WIDTH-1:0] ds,
                         logic [NUM_PORTS-1:0] cmp_valid, complete_t [NUM_PORTS-1:0] cmp,
                         logic [NUM_LATE-1:0] late_valid, late_t [NUM_LATE-1:0] late,
                         miss_mark_t [NUM_LOAD_PORTS-1:0] miss);
      pick_t picks[$];
      int first;
      int eligible;
      bit claimed[ROB_ENTRIES];

      decide(pend, picks, first, eligible);

      // dispatch writes and reports, matched against the state before this edge
      for (int i = 0; i < RENAME_WIDTH; i++)
      if (ds[i].valid) begin
        entry[ds[i].rob].old_preg = ds[i].old_preg;
        if (ds[i].exc) begin
          entry[ds[i].rob].complete = 1'b1;
          entry[ds[i].rob].exc = 1'b1;
          entry[ds[i].rob].cause = ds[i].cause;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++)
      if (cmp_valid[p] && holds(int'(cmp[p].rob), int'(cmp[p].thread), cmp[p].seq)) begin
        entry[cmp[p].rob].complete = 1'b1;
        entry[cmp[p].rob].exc = cmp[p].exc;
        entry[cmp[p].rob].cause = cmp[p].cause;
        entry[cmp[p].rob].missed = 1'b0;
      end
      for (int k = 0; k < NUM_LATE; k++)
      if (late_valid[k] && holds(int'(late[k].rob), int'(late[k].thread), late[k].seq)) begin
        entry[late[k].rob].complete = 1'b1;
        entry[late[k].rob].exc = late[k].exc;
        entry[late[k].rob].cause = late[k].cause;
        entry[late[k].rob].missed = 1'b0;
      end
      for (int l = 0; l < NUM_LOAD_PORTS; l++)
      if (miss[l].valid && holds(int'(miss[l].rob), int'(miss[l].thread), miss[l].seq))
        entry[miss[l].rob].missed = 1'b1;

      // decide stage: free, advance, fill the apply register
      for (int c = 0; c < COMMIT_WIDTH; c++) apply[c] = '0;
      foreach (picks[i]) begin
        int index;
        rob_entry_t e;
        index = entry_of(picks[i].thread, picks[i].seq);
        e = entry[index];
        apply[i].valid = 1'b1;
        apply[i].thread = thread_t'(e.thread);
        apply[i].seq = e.seq;
        apply[i].rob = rob_idx_t'(index);
        apply[i].ftag = e.ftag;
        apply[i].dst_valid = e.dst_valid;
        apply[i].dst_fp = e.dst_fp;
        apply[i].dst_areg = e.dst_areg;
        apply[i].dst_preg = e.dst_preg;
        apply[i].old_preg = e.old_preg;
        apply[i].is_load = e.is_load;
        apply[i].is_store = e.is_store;
        entry[index].valid = 1'b0;
        freed_cycle[index] = int'(cycle);
        head[picks[i].thread]++;
      end
      if (first >= 0) rr = (first + 1) % NUM_THREADS;

      // recovery
      for (int t = 0; t < NUM_THREADS; t++)
      if (flush[t].valid) begin
        seq_t keep;
        keep = flush[t].full ? head[t] : seq_t'(flush[t].seq + 1'b1);
        for (seq_t s = keep; s != next[t]; s++) begin
          entry[entry_of(t, s)].valid = 1'b0;
          freed_cycle[entry_of(t, s)] = int'(cycle);
        end
        next[t] = keep;
      end

      // allocation
      for (int i = 0; i < ROB_ENTRIES; i++) claimed[i] = 1'b0;
      for (int i = 0; i < RENAME_WIDTH; i++)
      if (r1[i].valid) begin
        int index;
        int t;
        index = int'(r1[i].rob);
        t = int'(r1[i].thread);
        claimed[index] = 1'b1;
        entry[index] = '{default: 0};
        entry[index].valid = 1'b1;
        entry[index].thread = t;
        entry[index].seq = r1[i].seq;
        entry[index].ftag = r1[i].uop.ftag;
        entry[index].dst_valid = r1[i].int_dst || r1[i].fp_dst;
        entry[index].dst_fp = r1[i].fp_dst;
        entry[index].dst_areg = r1[i].uop.dst.areg;
        entry[index].dst_preg = r1[i].preg;
        entry[index].is_load = r1[i].is_load;
        entry[index].is_store = r1[i].is_store;
        at[t][int'(r1[i].seq)] = index;
        next[t] = seq_t'(r1[i].seq + 1'b1);
      end

      // rule for the next offer
      for (int b = 0; b < ROB_BANKS; b++) begin
        int free_rows[$];
        bit on_offer[ROB_ROWS];
        keep_row[b].delete();
        for (int r = 0; r < ROB_ROWS; r++) on_offer[r] = 1'b0;
        for (int k = 0; k < ROB_BANK_PRESELECT; k++)
        if (offer_valid[b][k]) begin
          on_offer[offer_row[b][k]] = 1'b1;
          if (!claimed[entry_index(offer_row[b][k], b)]) keep_row[b].push_back(offer_row[b][k]);
        end
        for (int r = 0; r < ROB_ROWS; r++)
        if (!entry[entry_index(r, b)].valid && !on_offer[r]) free_rows.push_back(r);
        fill_count[b] = ROB_BANK_PRESELECT - keep_row[b].size();
        if (fill_count[b] > free_rows.size()) fill_count[b] = free_rows.size();
        fill_low[b] = free_rows.size() != 0 ? free_rows[0] : 0;
        fill_high[b] = free_rows.size() != 0 ? free_rows[free_rows.size()-1] : 0;
      end
      rule_set = 1'b1;
    endfunction
  endclass

endpackage
