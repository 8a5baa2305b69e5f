// Testbench load-store unit

`include "ysmt_assert.svh"

// Memory helpers take whole instruction words and use only some of their fields,
// and the memory model is updated in place by blocking assignments
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module ysmt_tb_lsu
  import ysmt_pkg::*;
#(
    parameter int unsigned RegionWords = 131072
) (
    input logic clk_i,
    input logic rst_ni,

    input issue_t                       load_issue_i,
    input issue_t                       store_issue_i,
    input flush_t  [    NumThreads-1:0] flush_i,
    input retire_t [NumRetireSlots-1:0] retire_i,

    output cpl_t         [NumCplPorts-1:0] cpl_o,
    output load_status_t                   load_status_o,
    output logic         [ NumThreads-1:0] sq_release_o,

    output rf_read_t [2:0] rf_read_o,
    input  xlen_t    [2:0] rf_read_data_i,
    output rf_read_t [1:0] rf_write_o,
    output xlen_t    [1:0] rf_write_data_o,

    output logic  [NumThreads-1:0] tohost_valid_o,
    output xlen_t [NumThreads-1:0] tohost_value_o,
    output logic  [NumThreads-1:0] finished_o
);

  localparam xlen_t TohostOffset = 64'h000f_f000;
  localparam int unsigned SqIndexSpace = 1 << SqIdxW;
  localparam int unsigned LoadStages = LoadStatusDelay;
  localparam int unsigned NumBanks = 8;

  localparam cause_t CauseLoadMisaligned = 6'd4;
  localparam cause_t CauseLoadFault = 6'd5;
  localparam cause_t CauseStoreMisaligned = 6'd6;
  localparam cause_t CauseStoreFault = 6'd7;

  localparam int unsigned ReadLoadBase = 0;
  localparam int unsigned ReadStoreBase = 1;
  localparam int unsigned ReadStoreData = 2;

  typedef struct packed {
    logic       valid;
    logic       committed;
    sq_idx_t    index;
    seq_t       seq;
    xlen_t      word;
    logic [7:0] mask;
    xlen_t      data;
  } store_entry_t;

  typedef struct packed {
    logic         valid;
    logic         killed;
    issue_uop_t   uop;
    xlen_t        address;
    load_status_e status;
    logic         exception;
    cause_t       cause;
    logic         refetch;
    xlen_t        value;
    int           ready_cycle;
  } load_t;

  // Memory and settings
  logic [63:0] memory[NumThreads * RegionWords];
  logic [NumThreads-1:0] active;
  int miss_pct[NumThreads];
  int conflict_pct[NumThreads];
  int miss_latency[NumThreads];
  int conflict_latency;
  xlen_t miss_addresses[$];
  xlen_t conflict_addresses[$];
  logic [63:0] seed;
  // Start outside reset, so the first reset loads the images from random initial values too
  logic in_reset = 1'b0;

  // State
  store_entry_t store_queue_q[NumThreads][SqEntries];
  sq_idx_t commit_pointer_q[NumThreads];
  sq_idx_t release_pointer_q[NumThreads];
  load_t load_pipe_q[LoadStages];
  load_t pending_q[$];
  load_t refill_q[$];
  load_t verified_q[$];
  load_t refilled_q[$];
  load_t load_cpl_q;
  load_t refill_cpl_q;
  cpl_t store_cpl_q;
  int bank_busy_until_q[NumBanks];
  logic [NumThreads-1:0] sq_release_q;
  logic [NumThreads-1:0] tohost_valid_q;
  xlen_t tohost_value_q[NumThreads];
  logic [NumThreads-1:0] finished_q;
  logic [63:0] random_q;
  int cycle_q;
  logic conflicted_q[$];

  `include "ysmt_tb_image.svh"

  function automatic logic in_region(xlen_t address, int unsigned thread);
    return address >= region_base(thread) && address - region_base(thread) < xlen_t'(RegionBytes);
  endfunction

  function automatic int unsigned word_index(xlen_t address, int unsigned thread);
    xlen_t offset;
    offset = address - region_base(thread);
    return thread * RegionWords + int'(offset[63:3]);
  endfunction

  // Split a comma-separated list of hex addresses
  function automatic void parse_addresses(string text, ref xlen_t addresses[$]);
    string item;
    xlen_t address;
    item = "";
    for (int position = 0; position <= text.len(); position++) begin
      if (position == text.len() || text[position] == ",") begin
        if (item.len() > 0 && $sscanf(item, "%h", address) == 1) addresses.push_back(address);
        item = "";
      end else begin
        item = {item, text.substr(position, position)};
      end
    end
  endfunction

  function automatic int word_position(xlen_t addresses[$], xlen_t address);
    foreach (addresses[position]) begin
      if (addresses[position][63:3] == address[63:3]) return position;
    end
    return -1;
  endfunction

  initial begin
    int value;
    string text;
    if ($value$plusargs("miss_address=%s", text)) parse_addresses(text, miss_addresses);
    if ($value$plusargs("conflict_address=%s", text)) parse_addresses(text, conflict_addresses);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("conflict_latency=%d", conflict_latency)) conflict_latency = 1;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (!$value$plusargs("miss_pct=%d", miss_pct[thread])) miss_pct[thread] = 0;
      if (!$value$plusargs("conflict_pct=%d", conflict_pct[thread])) conflict_pct[thread] = 0;
      if (!$value$plusargs("miss_latency=%d", miss_latency[thread])) miss_latency[thread] = 20;
      if ($value$plusargs($sformatf("miss_pct%0d=%%d", thread), value)) miss_pct[thread] = value;
      if ($value$plusargs($sformatf("conflict_pct%0d=%%d", thread), value)) begin
        conflict_pct[thread] = value;
      end
      if ($value$plusargs($sformatf("miss_latency%0d=%%d", thread), value)) begin
        miss_latency[thread] = value;
      end
    end
  end

  // Access size and byte mask of a load or store
  function automatic int unsigned access_bytes(insn_t insn);
    return 1 << insn[13:12];
  endfunction

  function automatic logic [7:0] access_mask(insn_t insn, xlen_t address);
    return 8'((32'(1) << access_bytes(insn)) - 1) << address[2:0];
  endfunction

  // Oldest stores of the thread before index limit, all presented
  function automatic logic older_stores_known(int unsigned thread, sq_idx_t limit);
    sq_idx_t index;
    store_entry_t entry;
    index = release_pointer_q[thread];
    while (index != limit) begin
      entry = store_queue_q[thread][index[SqIdxW-2:0]];
      if (!entry.valid || entry.index != index) return 1'b0;
      index = index + 1;
    end
    return 1'b1;
  endfunction

  // Memory with the older stores of the queue applied
  function automatic xlen_t load_value(int unsigned thread, load_t load);
    logic [63:0] word;
    sq_idx_t index;
    store_entry_t entry;
    xlen_t shifted;
    int unsigned bytes;
    word  = memory[word_index(load.address, thread)];
    index = release_pointer_q[thread];
    while (index != load.uop.sq_idx) begin
      entry = store_queue_q[thread][index[SqIdxW-2:0]];
      if (entry.valid && entry.index == index && entry.word == {load.address[63:3], 3'd0}) begin
        for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
          if (entry.mask[byte_index]) word[byte_index*8+:8] = entry.data[byte_index*8+:8];
        end
      end
      index = index + 1;
    end
    shifted = word >> (8 * load.address[2:0]);
    bytes   = access_bytes(load.uop.insn);
    if (bytes == 8) return shifted;
    if (load.uop.insn[14]) return shifted & ((xlen_t'(1) << (8 * bytes)) - 1);
    unique case (bytes)
      1: return {{56{shifted[7]}}, shifted[7:0]};
      2: return {{48{shifted[15]}}, shifted[15:0]};
      default: return {{32{shifted[31]}}, shifted[31:0]};
    endcase
  endfunction

  function automatic logic killed(flush_t flush, seq_t seq);
    return seq_killed(flush, seq);
  endfunction

  // Register-file reads for the two ports
  always_comb begin
    rf_read_o = '0;
    rf_read_o[ReadLoadBase].valid = load_issue_i.valid;
    rf_read_o[ReadLoadBase].rclass = load_issue_i.uop.src1_class;
    rf_read_o[ReadLoadBase].preg = load_issue_i.uop.src1;
    rf_read_o[ReadStoreBase].valid = store_issue_i.valid;
    rf_read_o[ReadStoreBase].rclass = store_issue_i.uop.src1_class;
    rf_read_o[ReadStoreBase].preg = store_issue_i.uop.src1;
    rf_read_o[ReadStoreData].valid = store_issue_i.valid;
    rf_read_o[ReadStoreData].rclass = store_issue_i.uop.src2_class;
    rf_read_o[ReadStoreData].preg = store_issue_i.uop.src2;
  end

  // Outputs, without completions and writes of micro-ops killed this cycle
  always_comb begin
    load_t last;
    last = load_pipe_q[LoadStages-1];
    load_status_o = '0;
    if (last.valid) begin
      load_status_o.valid = 1'b1;
      load_status_o.thread = last.uop.thread;
      load_status_o.seq = last.uop.seq;
      load_status_o.status = last.status;
    end

    cpl_o = '0;
    rf_write_o = '0;
    rf_write_data_o = '0;

    // Load completion and the hit write of S+4
    if (last.valid && !last.killed && !killed(
            flush_i[last.uop.thread], last.uop.seq
        ) && last.status == LoadHit && !last.exception) begin
      rf_write_o[0].valid  = 1'b1;
      rf_write_o[0].rclass = last.uop.dst_class;
      rf_write_o[0].preg   = last.uop.dst;
      rf_write_data_o[0]   = last.value;
    end
    if (load_cpl_q.valid && !killed(flush_i[load_cpl_q.uop.thread], load_cpl_q.uop.seq)) begin
      cpl_o[PortLoad].valid = 1'b1;
      cpl_o[PortLoad].thread = load_cpl_q.uop.thread;
      cpl_o[PortLoad].seq = load_cpl_q.uop.seq;
      cpl_o[PortLoad].rob_idx = load_cpl_q.uop.rob_idx;
      cpl_o[PortLoad].exception = load_cpl_q.exception;
      cpl_o[PortLoad].cause = load_cpl_q.cause;
      cpl_o[PortLoad].refetch = load_cpl_q.refetch;
    end

    // Refill completion and its write
    if (refill_cpl_q.valid && !killed(flush_i[refill_cpl_q.uop.thread], refill_cpl_q.uop.seq)) begin
      cpl_o[CplRefill].valid = 1'b1;
      cpl_o[CplRefill].thread = refill_cpl_q.uop.thread;
      cpl_o[CplRefill].seq = refill_cpl_q.uop.seq;
      cpl_o[CplRefill].rob_idx = refill_cpl_q.uop.rob_idx;
      cpl_o[CplRefill].dst_class = refill_cpl_q.uop.dst_class;
      cpl_o[CplRefill].dst = refill_cpl_q.uop.dst;
      rf_write_o[1].valid = 1'b1;
      rf_write_o[1].rclass = refill_cpl_q.uop.dst_class;
      rf_write_o[1].preg = refill_cpl_q.uop.dst;
      rf_write_data_o[1] = refill_cpl_q.value;
    end

    // Store completion
    if (store_cpl_q.valid && !killed(flush_i[store_cpl_q.thread], store_cpl_q.seq)) begin
      cpl_o[PortStore] = store_cpl_q;
    end

    sq_release_o = sq_release_q;
    tohost_valid_o = tohost_valid_q;
    finished_o = finished_q;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      tohost_value_o[thread] = tohost_value_q[thread];
    end
  end

  // Memory, store queue and loads. Each reset reloads the images, so a test can
  // run its program again from the start.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (in_reset !== 1'b1) load_images();
      in_reset = 1'b1;
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        for (int unsigned entry = 0; entry < SqEntries; entry++) begin
          store_queue_q[thread][entry] <= '0;
        end
        commit_pointer_q[thread] <= '0;
        release_pointer_q[thread] <= '0;
        tohost_value_q[thread] <= '0;
      end
      for (int unsigned stage = 0; stage < LoadStages; stage++) load_pipe_q[stage] <= '0;
      pending_q.delete();
      refill_q.delete();
      verified_q.delete();
      refilled_q.delete();
      conflicted_q.delete();
      foreach (conflict_addresses[position]) conflicted_q.push_back(1'b0);
      load_cpl_q   <= '0;
      refill_cpl_q <= '0;
      store_cpl_q  <= '0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) bank_busy_until_q[bank] <= 0;
      sq_release_q <= '0;
      tohost_valid_q <= '0;
      finished_q <= '0;
      random_q <= seed ^ 64'hd1b5_4a32_d192_ed03;
      cycle_q <= 0;
    end else begin
      store_entry_t store_queue[NumThreads][SqEntries];
      sq_idx_t commit_pointer[NumThreads];
      sq_idx_t release_pointer[NumThreads];
      load_t entering;
      load_t kept[$];
      logic [63:0] random;

      in_reset = 1'b0;
      random   = random_q;
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        store_queue[thread] = store_queue_q[thread];
        commit_pointer[thread] = commit_pointer_q[thread];
        release_pointer[thread] = release_pointer_q[thread];
      end

      // Drop killed stores, which are never committed
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        for (int unsigned entry = 0; entry < SqEntries; entry++) begin
          if (store_queue[thread][entry].valid && killed(
                  flush_i[thread], store_queue[thread][entry].seq
              )) begin
            if (store_queue[thread][entry].committed) begin
              $error("[lsu] thread %0d flush kills committed store %0d", thread,
                     store_queue[thread][entry].index);
            end
            store_queue[thread][entry].valid = 1'b0;
          end
        end
      end

      // Commit stores as they retire
      for (int unsigned slot = 0; slot < NumRetireSlots; slot++) begin
        if (retire_i[slot].valid && retire_i[slot].store && !retire_i[slot].trap) begin
          int unsigned  thread;
          store_entry_t entry;
          thread = int'(retire_i[slot].thread);
          entry  = store_queue[thread][commit_pointer[thread][SqIdxW-2:0]];
          if (!entry.valid || entry.index != commit_pointer[thread]) begin
            $error("[lsu] thread %0d retires store %0d that is not in the store queue", thread,
                   commit_pointer[thread]);
          end
          store_queue[thread][commit_pointer[thread][SqIdxW-2:0]].committed = 1'b1;
          commit_pointer[thread] = commit_pointer[thread] + 1;
        end
      end

      // Write the oldest committed store of each thread to memory
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        store_entry_t entry;
        entry = store_queue[thread][release_pointer[thread][SqIdxW-2:0]];
        sq_release_q[thread]   <= 1'b0;
        tohost_valid_q[thread] <= 1'b0;
        if (entry.valid && entry.committed && entry.index == release_pointer[thread]) begin
          int unsigned index;
          logic [63:0] word;
          if (in_region(entry.word, thread)) begin
            index = word_index(entry.word, thread);
            word  = memory[index];
            for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
              if (entry.mask[byte_index]) word[byte_index*8+:8] = entry.data[byte_index*8+:8];
            end
            memory[index] = word;
            if (entry.word == region_base(thread) + TohostOffset && entry.mask != '0) begin
              tohost_valid_q[thread] <= 1'b1;
              tohost_value_q[thread] <= word;
              if (word[0]) finished_q[thread] <= 1'b1;
            end
          end
          store_queue[thread][release_pointer[thread][SqIdxW-2:0]].valid = 1'b0;
          release_pointer[thread] = release_pointer[thread] + 1;
          sq_release_q[thread] <= 1'b1;
        end
      end

      // Take a store from STA and complete it in S+2
      store_cpl_q <= '0;
      if (store_issue_i.valid) begin
        issue_uop_t uop;
        xlen_t address;
        store_entry_t entry;
        cpl_t cpl;
        int unsigned thread;
        uop = store_issue_i.uop;
        thread = int'(uop.thread);
        address = rf_read_data_i[ReadStoreBase] + {{52{uop.insn[31]}}, uop.insn[31:25], uop.insn[11:7]};
        cpl = '0;
        cpl.valid = 1'b1;
        cpl.thread = uop.thread;
        cpl.seq = uop.seq;
        cpl.rob_idx = uop.rob_idx;
        entry = '0;
        entry.valid = 1'b1;
        entry.index = uop.sq_idx;
        entry.seq = uop.seq;
        entry.word = {address[63:3], 3'd0};
        if ((address & (xlen_t'(access_bytes(uop.insn)) - 1)) != '0) begin
          cpl.exception = 1'b1;
          cpl.cause = CauseStoreMisaligned;
        end else if (!in_region(address, thread)) begin
          cpl.exception = 1'b1;
          cpl.cause = CauseStoreFault;
        end else begin
          entry.mask = access_mask(uop.insn, address);
          entry.data = rf_read_data_i[ReadStoreData] << (8 * address[2:0]);
        end
        if (store_queue[thread][uop.sq_idx[SqIdxW-2:0]].valid) begin
          $error("[lsu] thread %0d store index %0d is still in use", thread, uop.sq_idx);
        end
        store_queue[thread][uop.sq_idx[SqIdxW-2:0]] = entry;
        store_cpl_q <= cpl;
      end

      // Loads reach S+4 with their status
      entering = load_pipe_q[LoadStages-2];
      if (entering.valid) begin
        int unsigned thread;
        int unsigned bank;
        int forced_conflict;
        thread = int'(entering.uop.thread);
        bank = int'(entering.address[5:3]);
        entering.killed = entering.killed || killed(flush_i[thread], entering.uop.seq);
        random = next_random(random);
        // Force the status of loads to listed words. A conflict word conflicts on
        // its first load only, so the load can complete when it comes back.
        forced_conflict = word_position(conflict_addresses, entering.address);
        if (forced_conflict >= 0 && conflicted_q[forced_conflict]) forced_conflict = -1;
        if (entering.exception) begin
          entering.status = LoadHit;
        end else if (forced_conflict >= 0) begin
          entering.status = LoadConflict;
          conflicted_q[forced_conflict] = 1'b1;
        end else if (word_position(miss_addresses, entering.address) >= 0) begin
          entering.status = LoadMiss;
          entering.ready_cycle = cycle_q + 1 + miss_latency[thread];
        end else if (cycle_q < bank_busy_until_q[bank] ||
                     int'(random % 100) < conflict_pct[thread]) begin
          entering.status = LoadConflict;
          bank_busy_until_q[bank] <= cycle_q + conflict_latency;
        end else if (int'((random >> 8) % 100) < miss_pct[thread]) begin
          entering.status = LoadMiss;
          entering.ready_cycle = cycle_q + 1 + miss_latency[thread];
        end else begin
          entering.status = LoadHit;
          entering.value  = load_value(thread, entering);
        end
      end

      // Completions for loads whose older stores are all known
      kept.delete();
      foreach (pending_q[position]) begin
        load_t load;
        load = pending_q[position];
        if (killed(flush_i[load.uop.thread], load.uop.seq)) continue;
        if (older_stores_known(int'(load.uop.thread), load.uop.sq_idx)) begin
          load.refetch = load_value(int'(load.uop.thread), load) != load.value;
          verified_q.push_back(load);
        end else begin
          kept.push_back(load);
        end
      end
      pending_q = kept;
      kept.delete();
      foreach (refill_q[position]) begin
        load_t load;
        load = refill_q[position];
        if (killed(flush_i[load.uop.thread], load.uop.seq)) continue;
        if (cycle_q >= load.ready_cycle && older_stores_known(
                int'(load.uop.thread), load.uop.sq_idx
            )) begin
          load.value = load_value(int'(load.uop.thread), load);
          refilled_q.push_back(load);
        end else begin
          kept.push_back(load);
        end
      end
      refill_q = kept;
      kept.delete();
      foreach (verified_q[position]) begin
        if (!killed(flush_i[verified_q[position].uop.thread], verified_q[position].uop.seq)) begin
          kept.push_back(verified_q[position]);
        end
      end
      verified_q = kept;
      kept.delete();
      foreach (refilled_q[position]) begin
        if (!killed(flush_i[refilled_q[position].uop.thread], refilled_q[position].uop.seq)) begin
          kept.push_back(refilled_q[position]);
        end
      end
      refilled_q = kept;

      // The LD port completes hits in S+4 and verified loads when it is free. A hit
      // with an older store still unknown waits, and is refetched if that store
      // changes its value.
      load_cpl_q <= '0;
      if (entering.valid && !entering.killed && entering.status == LoadHit) begin
        if (entering.exception || older_stores_known(
                int'(entering.uop.thread), entering.uop.sq_idx
            )) begin
          load_cpl_q <= entering;
        end else begin
          pending_q.push_back(entering);
        end
      end else if (verified_q.size() > 0) begin
        load_cpl_q <= verified_q.pop_front();
      end
      if (entering.valid && !entering.killed && entering.status == LoadMiss) begin
        refill_q.push_back(entering);
      end

      // The refill port completes one miss per cycle
      refill_cpl_q <= '0;
      if (refilled_q.size() > 0) refill_cpl_q <= refilled_q.pop_front();

      // Advance the load pipeline and take a new load
      for (int unsigned stage = LoadStages - 1; stage > 0; stage--) begin
        load_pipe_q[stage] <= load_pipe_q[stage-1];
        if (load_pipe_q[stage-1].valid && killed(
                flush_i[load_pipe_q[stage-1].uop.thread], load_pipe_q[stage-1].uop.seq
            )) begin
          load_pipe_q[stage].killed <= 1'b1;
        end
      end
      load_pipe_q[LoadStages-1] <= entering;
      begin
        load_t load;
        load = '0;
        if (load_issue_i.valid) begin
          xlen_t address;
          address = rf_read_data_i[ReadLoadBase] + {{52{load_issue_i.uop.insn[31]}},
                                                    load_issue_i.uop.insn[31:20]};
          load.valid = 1'b1;
          load.uop = load_issue_i.uop;
          load.address = address;
          if ((address & (xlen_t'(access_bytes(load_issue_i.uop.insn)) - 1)) != '0) begin
            load.exception = 1'b1;
            load.cause = CauseLoadMisaligned;
          end else if (!in_region(address, int'(load_issue_i.uop.thread))) begin
            load.exception = 1'b1;
            load.cause = CauseLoadFault;
          end
        end
        load_pipe_q[0] <= load;
      end

      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        store_queue_q[thread] <= store_queue[thread];
        commit_pointer_q[thread] <= commit_pointer[thread];
        release_pointer_q[thread] <= release_pointer[thread];
      end
      random_q <= random;
      cycle_q  <= cycle_q + 1;
    end
  end

  // Port rules
  `YSMT_ASSERT(LoadClass, !load_issue_i.valid || load_issue_i.uop.uop_class == UopLoad)
  `YSMT_ASSERT(StoreClass, !store_issue_i.valid || store_issue_i.uop.uop_class == UopStore)
  `YSMT_ASSERT(LoadNotKilled, !load_issue_i.valid || !seq_killed(flush_i[load_issue_i.uop.thread],
                                                                 load_issue_i.uop.seq))
  `YSMT_ASSERT(StoreNotKilled, !store_issue_i.valid || !seq_killed(
               flush_i[store_issue_i.uop.thread], store_issue_i.uop.seq))

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
