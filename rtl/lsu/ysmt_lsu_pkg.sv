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
    logic                                 valid;
    thread_t                              thread;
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

endpackage
