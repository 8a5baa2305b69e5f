// Yola-SMT load-store unit package

package ysmt_lsu_pkg;

  // Threads and queues
  localparam int unsigned NumThreads = 4;
  localparam int unsigned ThreadW = $clog2(NumThreads);
  localparam int unsigned LqEntries = 16;
  localparam int unsigned SqEntries = 16;
  localparam int unsigned LqEntryW = $clog2(LqEntries);
  localparam int unsigned SqEntryW = $clog2(SqEntries);
  localparam int unsigned LqIdxW = LqEntryW + 1;
  localparam int unsigned SqIdxW = SqEntryW + 1;
  localparam int unsigned LqCountW = $clog2(LqEntries + 1);
  localparam int unsigned SqCountW = $clog2(SqEntries + 1);

  // Core interface widths, as in the engine
  localparam int unsigned DispatchWidth = 4;
  localparam int unsigned CommitWidth = 4;
  localparam int unsigned CommitCountW = $clog2(CommitWidth + 1);
  localparam int unsigned SeqW = 9;
  localparam int unsigned SeqHalf = 2 ** (SeqW - 1);
  localparam int unsigned RobIdxW = 8;
  localparam int unsigned PregW = 8;
  localparam int unsigned XLen = 64;
  localparam int unsigned InsnW = 32;
  localparam int unsigned CauseW = 6;

  // Addresses, words and lines
  localparam int unsigned PaddrW = 56;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned WordOffsetW = $clog2(WordBytes);
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetW = $clog2(LineBytes);
  localparam int unsigned WordAddrW = PaddrW - WordOffsetW;
  localparam int unsigned LineAddrW = PaddrW - LineOffsetW;

  // Memory range reset values of the top parameters, end exclusive
  localparam logic [PaddrW-1:0] DefaultMemBase = PaddrW'(64'h0000_0000_8000_0000);
  localparam logic [PaddrW-1:0] DefaultMemLimit = PaddrW'(64'h0000_0001_0000_0000);

  // Exception causes
  localparam logic [CauseW-1:0] CauseLoadMisaligned = CauseW'(4);
  localparam logic [CauseW-1:0] CauseLoadAccess = CauseW'(5);
  localparam logic [CauseW-1:0] CauseStoreMisaligned = CauseW'(6);
  localparam logic [CauseW-1:0] CauseStoreAccess = CauseW'(7);

  // Instruction fields
  localparam logic [6:0] OpcodeLoad = 7'b0000011;
  localparam logic [6:0] OpcodeLoadFp = 7'b0000111;
  localparam logic [6:0] OpcodeStore = 7'b0100011;
  localparam logic [6:0] OpcodeStoreFp = 7'b0100111;

  // Parked loads ask for a load-port slot after this many cycles without one
  localparam int unsigned SlotWait = 8;
  localparam int unsigned SlotWaitW = $clog2(SlotWait + 1);

  // Scalar types
  typedef logic [ThreadW-1:0] thread_t;
  typedef logic [NumThreads-1:0] thread_mask_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [RobIdxW-1:0] rob_idx_t;
  typedef logic [PregW-1:0] preg_t;
  typedef logic [LqIdxW-1:0] lq_idx_t;
  typedef logic [SqIdxW-1:0] sq_idx_t;
  typedef logic [LqEntryW-1:0] lq_entry_t;
  typedef logic [SqEntryW-1:0] sq_entry_t;
  typedef logic [LqCountW-1:0] lq_count_t;
  typedef logic [SqCountW-1:0] sq_count_t;
  typedef logic [CommitCountW-1:0] commit_count_t;
  typedef logic [XLen-1:0] xlen_t;
  typedef logic [InsnW-1:0] insn_t;
  typedef logic [CauseW-1:0] cause_t;
  typedef logic [PaddrW-1:0] paddr_t;
  typedef logic [WordAddrW-1:0] word_addr_t;
  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [WordBytes-1:0] byte_mask_t;

  // Register class of a load's destination, encoded as in the engine
  typedef enum logic [1:0] {
    RegNone = 2'd0,
    RegInt  = 2'd1,
    RegFp   = 2'd2
  } reg_class_e;

  typedef enum logic [1:0] {
    MemLoad  = 2'd0,
    MemStore = 2'd1,
    MemFence = 2'd2
  } mem_kind_e;

  // Log2 of the access size in bytes
  typedef enum logic [1:0] {
    Size1 = 2'd0,
    Size2 = 2'd1,
    Size4 = 2'd2,
    Size8 = 2'd3
  } size_e;

  // Load status, encoded as in the engine
  typedef enum logic [1:0] {
    LoadHit      = 2'd0,
    LoadMiss     = 2'd1,
    LoadConflict = 2'd2
  } load_status_e;

  // Answer of the data cache to a read (Done is a hit) or a write
  typedef enum logic [2:0] {
    CacheDone     = 3'd0,
    CacheMiss     = 3'd1,
    CacheBusy     = 3'd2,
    CacheConflict = 3'd3,
    CacheError    = 3'd4
  } cache_answer_e;

  // Reason a load waits in its entry
  typedef enum logic [2:0] {
    ParkNone    = 3'd0,
    ParkMiss    = 3'd1,
    ParkBusy    = 3'd2,
    ParkOverlap = 3'd3,
    ParkFence   = 3'd4,
    ParkCareful = 3'd5
  } park_reason_e;

  // Entry vectors and picks
  typedef logic [LqEntries-1:0] lq_vec_t;
  typedef logic [SqEntries-1:0] sq_vec_t;

  typedef struct packed {
    logic      valid;
    lq_entry_t entry;
  } lq_pick_t;

  typedef struct packed {
    logic      valid;
    sq_entry_t entry;
  } sq_pick_t;

  // Execution state of a load entry
  typedef enum logic [1:0] {
    LoadIdle   = 2'd0,
    LoadFlight = 2'd1,
    LoadParked = 2'd2,
    LoadDone   = 2'd3
  } load_state_e;

  // Drain state of a store entry
  typedef enum logic [2:0] {
    StoreWait      = 3'd0,
    StoreSent      = 3'd1,
    StoreMiss      = 3'd2,
    StoreBusy      = 3'd3,
    StorePerformed = 3'd4
  } store_state_e;

  // Outcome of a load in W
  typedef enum logic [2:0] {
    FinishPerformed = 3'd0,
    FinishFault     = 3'd1,
    FinishMiss      = 3'd2,
    FinishBusy      = 3'd3,
    FinishRetry     = 3'd4,
    FinishRequeue   = 3'd5
  } load_finish_e;

  typedef struct packed {
    logic         valid;
    logic         wrap;
    seq_t         seq;
    sq_idx_t      sq_idx;
    rob_idx_t     rob_idx;
    reg_class_e   dst_class;
    preg_t        dst;
    paddr_t       addr;
    size_e        size;
    logic         zero_extend;
    logic         fp;
    byte_mask_t   mask;
    load_state_e  state;
    park_reason_e reason;
    logic         woken;
    logic         reading;
    logic         performed;
    logic         changed;
    logic         forwarded;
    sq_idx_t      source;
    sq_entry_t    wait_store;
  } load_entry_t;

  typedef struct packed {
    logic         valid;
    logic         wrap;
    logic         fence;
    seq_t         seq;
    lq_idx_t      lq_idx;
    logic         committed;
    logic         addressed;
    logic         faulted;
    word_addr_t   word;
    byte_mask_t   mask;
    xlen_t        data;
    store_state_e state;
  } store_entry_t;

  // Entries written at dispatch
  typedef struct packed {
    logic    wrap;
    seq_t    seq;
    sq_idx_t sq_idx;
  } load_alloc_t;

  typedef struct packed {
    logic    wrap;
    logic    fence;
    seq_t    seq;
    lq_idx_t lq_idx;
  } store_alloc_t;

  // Load entry written when a load enters A
  typedef struct packed {
    logic       valid;
    logic       port;
    thread_t    thread;
    lq_entry_t  entry;
    rob_idx_t   rob_idx;
    reg_class_e dst_class;
    preg_t      dst;
    paddr_t     addr;
    size_e      size;
    logic       zero_extend;
    logic       fp;
    byte_mask_t mask;
  } load_issue_t;

  // Load entry marked at the end of M
  typedef struct packed {
    logic         valid;
    thread_t      thread;
    lq_entry_t    entry;
    logic         park;
    park_reason_e reason;
    sq_entry_t    wait_store;
    logic         forwarded;
    sq_idx_t      source;
  } load_mark_t;

  // Load entry updated at the end of W
  typedef struct packed {
    logic         valid;
    thread_t      thread;
    lq_entry_t    entry;
    load_finish_e outcome;
  } load_finish_t;

  // Load picked to execute again, with its entry
  typedef struct packed {
    logic        valid;
    thread_t     thread;
    lq_entry_t   entry;
    load_entry_t fields;
  } load_replay_t;

  // Forwarding search of a load in M and its result
  typedef struct packed {
    logic       valid;
    thread_t    thread;
    sq_idx_t    bound;
    word_addr_t word;
    byte_mask_t mask;
  } store_search_t;

  typedef struct packed {
    logic      overlap;
    logic      full;
    sq_entry_t entry;
    sq_idx_t   idx;
  } store_match_t;

  // Search of younger loads by a store in M
  typedef struct packed {
    logic       valid;
    thread_t    thread;
    lq_idx_t    bound;
    sq_idx_t    sq_idx;
    word_addr_t word;
    byte_mask_t mask;
  } load_search_t;

  // Search of younger changed loads by a performing load in M
  typedef struct packed {
    logic       valid;
    thread_t    thread;
    lq_idx_t    lq_idx;
    line_addr_t line;
  } line_search_t;

  // Store address, mask and data written at the end of A
  typedef struct packed {
    logic       valid;
    thread_t    thread;
    sq_entry_t  entry;
    logic       faulted;
    word_addr_t word;
    byte_mask_t mask;
    xlen_t      data;
  } store_write_t;

  // Group of store entries of one thread in one cache write
  typedef struct packed {
    logic    valid;
    thread_t thread;
    sq_vec_t entries;
  } store_group_t;

  // Oldest entry of a thread with some property
  typedef struct packed {
    logic    valid;
    sq_idx_t idx;
  } sq_point_t;

  typedef struct packed {
    logic    valid;
    lq_idx_t idx;
  } lq_point_t;

  // Flush of one thread, with the engine's rule
  typedef struct packed {
    logic valid;
    logic all;
    seq_t boundary;
  } lsu_flush_t;

  // Dispatch of one thread, slots valid as a prefix in program order
  typedef struct packed {
    logic      valid;
    mem_kind_e kind;
    seq_t      seq;
    lq_idx_t   lq_idx;
    sq_idx_t   sq_idx;
  } lsu_disp_slot_t;

  typedef struct packed {
    logic                               valid;
    thread_t                            thread;
    lsu_disp_slot_t [DispatchWidth-1:0] slot;
  } lsu_dispatch_t;

  // Load presented on the load port in A
  typedef struct packed {
    logic       valid;
    thread_t    thread;
    seq_t       seq;
    rob_idx_t   rob_idx;
    lq_idx_t    lq_idx;
    sq_idx_t    sq_idx;
    reg_class_e dst_class;
    preg_t      dst;
    insn_t      insn;
    xlen_t      base;
  } lsu_load_req_t;

  // Store presented on the store port in A
  typedef struct packed {
    logic     valid;
    thread_t  thread;
    seq_t     seq;
    rob_idx_t rob_idx;
    lq_idx_t  lq_idx;
    sq_idx_t  sq_idx;
    insn_t    insn;
    xlen_t    base;
    xlen_t    data;
  } lsu_store_req_t;

  // Commit of one thread, oldest first
  typedef struct packed {
    logic          valid;
    thread_t       thread;
    commit_count_t loads;
    commit_count_t stores;
  } lsu_commit_t;

  // Credits returned to the core, per thread
  typedef struct packed {
    lq_count_t loads;
    sq_count_t stores;
  } lsu_release_t;

  typedef struct packed {
    logic         valid;
    thread_t      thread;
    seq_t         seq;
    load_status_e status;
  } lsu_status_t;

  // Completion of a load or store, with the load result for the register file
  typedef struct packed {
    logic       valid;
    thread_t    thread;
    seq_t       seq;
    rob_idx_t   rob_idx;
    logic       exception;
    cause_t     cause;
    logic       refetch;
    reg_class_e dst_class;
    preg_t      dst;
    xlen_t      data;
  } lsu_cpl_t;

  // Data cache port
  typedef struct packed {
    logic    valid;
    thread_t thread;
    paddr_t  addr;
    size_e   size;
  } dc_read_req_t;

  typedef struct packed {
    logic          valid;
    cache_answer_e answer;
    xlen_t         data;
  } dc_read_resp_t;

  typedef struct packed {
    logic       valid;
    thread_t    thread;
    word_addr_t word;
    byte_mask_t mask;
    xlen_t      data;
  } dc_write_req_t;

  typedef struct packed {
    logic          valid;
    cache_answer_e answer;
  } dc_write_resp_t;

  // Fill or invalidation of one line
  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } dc_line_t;

  // Check whether a flush kills an uncommitted micro-op
  function automatic logic flush_kills(lsu_flush_t flush, seq_t seq);
    seq_t distance;
    distance = seq - flush.boundary;
    return flush.valid && (flush.all || 32'(distance) < SeqHalf);
  endfunction

  // Check whether store index a is older than bound b of the same thread
  function automatic logic sq_before(sq_idx_t a, sq_idx_t b);
    sq_idx_t distance;
    distance = b - a;
    return distance != '0 && 32'(distance) <= SqEntries;
  endfunction

  // Check whether load index a is older than bound b of the same thread
  function automatic logic lq_before(lq_idx_t a, lq_idx_t b);
    lq_idx_t distance;
    distance = b - a;
    return distance != '0 && 32'(distance) <= LqEntries;
  endfunction

  // Decoders read only their own fields of the instruction or the address
  /* verilator lint_off UNUSEDSIGNAL */

  // Decode the immediate of a load or a store
  function automatic xlen_t load_offset(insn_t insn);
    return {{(XLen - 12) {insn[31]}}, insn[31:20]};
  endfunction

  function automatic xlen_t store_offset(insn_t insn);
    return {{(XLen - 12) {insn[31]}}, insn[31:25], insn[11:7]};
  endfunction

  // Decode size and extension of a load; FLW and FLD share funct3 with LW and LD
  function automatic size_e access_size(insn_t insn);
    return size_e'(insn[13:12]);
  endfunction

  function automatic logic load_unsigned(insn_t insn);
    return insn[14];
  endfunction

  function automatic logic load_fp(insn_t insn);
    return insn[6:0] == OpcodeLoadFp;
  endfunction

  // Place the bytes of an access in the lanes of its 8-byte word
  function automatic byte_mask_t lane_mask(paddr_t addr, size_e size);
    byte_mask_t mask;
    unique case (size)
      Size1:   mask = 8'b0000_0001;
      Size2:   mask = 8'b0000_0011;
      Size4:   mask = 8'b0000_1111;
      default: mask = 8'b1111_1111;
    endcase
    return mask << addr[WordOffsetW-1:0];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Find the first set entry at or after start, in circular order
  // The picks split the vector at start with a compare instead of rotating it, so that
  // synthesis sees no variable shifts.
  function automatic lq_pick_t lq_first(lq_vec_t vec, lq_entry_t start);
    lq_vec_t   upper;
    lq_vec_t   chosen;
    lq_vec_t   lowest;
    lq_entry_t entry;
    for (int unsigned index = 0; index < LqEntries; index++) begin
      upper[index] = lq_entry_t'(index) >= start;
    end
    chosen = (vec & upper) != '0 ? vec & upper : vec;
    lowest = chosen & (~chosen + lq_vec_t'(1));
    entry  = '0;
    for (int unsigned index = 0; index < LqEntries; index++) begin
      if (lowest[index]) begin
        entry = entry | lq_entry_t'(index);
      end
    end
    return '{valid: vec != '0, entry: entry};
  endfunction

  function automatic sq_pick_t sq_first(sq_vec_t vec, sq_entry_t start);
    sq_vec_t   upper;
    sq_vec_t   chosen;
    sq_vec_t   lowest;
    sq_entry_t entry;
    for (int unsigned index = 0; index < SqEntries; index++) begin
      upper[index] = sq_entry_t'(index) >= start;
    end
    chosen = (vec & upper) != '0 ? vec & upper : vec;
    lowest = chosen & (~chosen + sq_vec_t'(1));
    entry  = '0;
    for (int unsigned index = 0; index < SqEntries; index++) begin
      if (lowest[index]) begin
        entry = entry | sq_entry_t'(index);
      end
    end
    return '{valid: vec != '0, entry: entry};
  endfunction

  // Find the last set entry before bound, in circular order
  function automatic sq_pick_t sq_last(sq_vec_t vec, sq_entry_t bound);
    sq_vec_t   lower;
    sq_vec_t   chosen;
    sq_vec_t   reversed;
    sq_vec_t   highest;
    sq_entry_t entry;
    for (int unsigned index = 0; index < SqEntries; index++) begin
      lower[index] = sq_entry_t'(index) < bound;
    end
    chosen = (vec & lower) != '0 ? vec & lower : vec;
    reversed = {<<{chosen}};
    highest = reversed & (~reversed + sq_vec_t'(1));
    entry = '0;
    for (int unsigned index = 0; index < SqEntries; index++) begin
      if (highest[index]) begin
        entry = entry | sq_entry_t'(SqEntries - 1 - index);
      end
    end
    return '{valid: vec != '0, entry: entry};
  endfunction

  // Count the entries from start up to entry, in circular order
  function automatic lq_entry_t lq_offset(lq_entry_t entry, lq_entry_t start);
    return entry - start;
  endfunction

  function automatic sq_entry_t sq_offset(sq_entry_t entry, sq_entry_t start);
    return entry - start;
  endfunction

  // Check whether entry a comes before entry b of a queue whose head is at head
  function automatic logic sq_entry_before(sq_entry_t a, sq_entry_t b, sq_entry_t head);
    return (a - head) < (b - head);
  endfunction

  function automatic logic lq_entry_before(lq_entry_t a, lq_entry_t b, lq_entry_t head);
    return (a - head) < (b - head);
  endfunction

  // Check whether an access of size at a word offset is aligned
  function automatic logic access_aligned(logic [WordOffsetW-1:0] offset, size_e size);
    unique case (size)
      Size1:   return 1'b1;
      Size2:   return offset[0] == 1'b0;
      Size4:   return offset[1:0] == 2'b00;
      default: return offset == '0;
    endcase
  endfunction

  // Take the line or the word of an address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_addr_t word_line(word_addr_t word);
    return word[WordAddrW-1:LineOffsetW-WordOffsetW];
  endfunction

  function automatic line_addr_t addr_line(paddr_t addr);
    return addr[PaddrW-1:LineOffsetW];
  endfunction

  function automatic word_addr_t addr_word(paddr_t addr);
    return addr[PaddrW-1:WordOffsetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
