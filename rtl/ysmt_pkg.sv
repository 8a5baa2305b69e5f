// Yola-SMT engine package

package ysmt_pkg;

  // Threads and pool sizes
`ifdef YSMT_NUM_THREADS
  localparam int unsigned NumThreads = `YSMT_NUM_THREADS;
`else
  localparam int unsigned NumThreads = 4;
`endif
`ifdef YSMT_INT_SPARE
  localparam int unsigned IntSpare = `YSMT_INT_SPARE;
`else
  localparam int unsigned IntSpare = 131;
`endif
`ifdef YSMT_FP_SPARE
  localparam int unsigned FpSpare = `YSMT_FP_SPARE;
`else
  localparam int unsigned FpSpare = 64;
`endif

  localparam int unsigned ThreadW = (NumThreads > 1) ? $clog2(NumThreads) : 1;

  localparam int unsigned Width = 4;
  localparam int unsigned WidthCountW = 3;
  localparam int unsigned XLen = 64;
  localparam int unsigned InsnW = 32;
  localparam int unsigned ArchRegW = 5;
  localparam int unsigned NumArchRegs = 32;
  localparam int unsigned CauseW = 6;

  // x0 is hardwired to physical register 0, so each thread maps 31 integer registers
  localparam int unsigned NumIntPregs = 1 + 31 * NumThreads + IntSpare;
  localparam int unsigned NumFpPregs = 32 * NumThreads + FpSpare;
  localparam int unsigned PregW = 8;

  // Reorder buffer
  localparam int unsigned RobBanks = 4;
`ifdef YSMT_ROB_ROWS
  localparam int unsigned RobRows = `YSMT_ROB_ROWS;
`else
  localparam int unsigned RobRows = 64;
`endif
  localparam int unsigned RobEntries = RobRows * RobBanks;
  localparam int unsigned RobRowW = $clog2(RobRows);
  localparam int unsigned RobBankW = $clog2(RobBanks);
  localparam int unsigned RobIdxW = RobRowW + RobBankW;
  localparam int unsigned RobCountW = $clog2(RobEntries + 1);
  localparam int unsigned SeqW = $clog2(RobEntries) + 1;

  // Checkpoints
  localparam int unsigned NumCheckpoints = 24;
  localparam int unsigned MaxCheckpointsPerThread = 8;
  localparam int unsigned StaticCheckpointsPerThread =
      (NumCheckpoints / NumThreads < MaxCheckpointsPerThread) ?
      NumCheckpoints / NumThreads : MaxCheckpointsPerThread;
  localparam int unsigned CpIdW = $clog2(NumCheckpoints);

  // Issue queues
  localparam int unsigned NumQueues = 4;
  localparam int unsigned Iq0Entries = 24;
  localparam int unsigned Iq1Entries = 24;
  localparam int unsigned MqEntries = 32;
  localparam int unsigned FqEntries = 24;
  localparam int unsigned MaxQueueEntries = 32;
  localparam int unsigned QueueCountW = $clog2(MaxQueueEntries + 1);

  // Ports
  localparam int unsigned NumIssuePorts = 7;
  localparam int unsigned NumCplPorts = 9;
  localparam int unsigned NumWakeupBuses = 8;
  localparam int unsigned NumRetireSlots = 4;
  localparam int unsigned PoisonW = 3;

  // Wakeup delay after select, in cycles
  localparam int unsigned WakeDelayAlu = 0;
  localparam int unsigned WakeDelayFp = 1;
  localparam int unsigned WakeDelayMul = 2;
  localparam int unsigned WakeDelayLoad = 3;

  // Load status arrives this many cycles after the load is on its port
  localparam int unsigned LoadStatusDelay = 3;

  // Store queue of the LSU, per thread
  localparam int unsigned SqEntries = 16;
  localparam int unsigned SqIdxW = $clog2(SqEntries) + 1;

  // Recovery
  localparam int unsigned RedirectLogDepth = 4;
  localparam int unsigned CommitPassLimit = 3;

  // Scalar types
  typedef logic [ThreadW-1:0] thread_t;
  typedef logic [NumThreads-1:0] thread_mask_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [RobIdxW-1:0] rob_idx_t;
  typedef logic [RobRowW-1:0] rob_row_t;
  typedef logic [PregW-1:0] preg_t;
  typedef logic [ArchRegW-1:0] areg_t;
  typedef logic [CpIdW-1:0] cp_id_t;
  typedef logic [SqIdxW-1:0] sq_idx_t;
  typedef logic [PoisonW-1:0] poison_t;
  typedef logic [XLen-1:0] xlen_t;
  typedef logic [InsnW-1:0] insn_t;
  typedef logic [CauseW-1:0] cause_t;
  typedef logic [WidthCountW-1:0] count_t;

  typedef enum logic [1:0] {
    RegNone = 2'd0,
    RegInt  = 2'd1,
    RegFp   = 2'd2
  } reg_class_e;

  typedef enum logic [2:0] {
    UopAlu    = 3'd0,
    UopBranch = 3'd1,
    UopMul    = 3'd2,
    UopDiv    = 3'd3,
    UopLoad   = 3'd4,
    UopStore  = 3'd5,
    UopFp     = 3'd6,
    UopNone   = 3'd7
  } uop_class_e;

  typedef enum logic [2:0] {
    PortAlu0  = 3'd0,
    PortAluBr = 3'd1,
    PortAlu1  = 3'd2,
    PortMdu   = 3'd3,
    PortLoad  = 3'd4,
    PortStore = 3'd5,
    PortFp    = 3'd6,
    PortNone  = 3'd7
  } port_e;

  // Completion ports beyond the seven issue ports
  localparam int unsigned CplDiv = 7;
  localparam int unsigned CplRefill = 8;

  typedef enum logic [2:0] {
    BusAlu0   = 3'd0,
    BusAluBr  = 3'd1,
    BusAlu1   = 3'd2,
    BusMul    = 3'd3,
    BusLoad   = 3'd4,
    BusFp     = 3'd5,
    BusDiv    = 3'd6,
    BusRefill = 3'd7
  } bus_e;

  typedef enum logic [1:0] {
    QueueIq0 = 2'd0,
    QueueIq1 = 2'd1,
    QueueMq  = 2'd2,
    QueueFq  = 2'd3
  } queue_e;

  typedef enum logic [1:0] {
    LoadHit      = 2'd0,
    LoadMiss     = 2'd1,
    LoadConflict = 2'd2
  } load_status_e;

  typedef enum logic [2:0] {
    RedirectMispredict = 3'd0,
    RedirectTrap       = 3'd1,
    RedirectRefetch    = 3'd2,
    RedirectStop       = 3'd3,
    RedirectResume     = 3'd4
  } redirect_kind_e;

  typedef enum logic [1:0] {
    ThreadRunning = 2'd0,
    ThreadParked  = 2'd1,
    ThreadStopped = 2'd2
  } thread_state_e;

  // Front-end micro-op
  typedef struct packed {
    xlen_t      pc;
    insn_t      insn;
    xlen_t      pred_npc;
    uop_class_e uop_class;
    reg_class_e src1_class;
    areg_t      src1;
    reg_class_e src2_class;
    areg_t      src2;
    reg_class_e dst_class;
    areg_t      dst;
    logic       branch;
    logic       serialize;
    logic       wfi;
    logic       exception;
    cause_t     cause;
  } fe_uop_t;

  typedef struct packed {
    logic           valid;
    redirect_kind_e kind;
    xlen_t          pc;
  } redirect_t;

  // Flush broadcast: kills every micro-op of the thread at or younger than boundary
  typedef struct packed {
    logic valid;
    logic all;
    seq_t boundary;
  } flush_t;

  // Micro-op presented on an issue port
  typedef struct packed {
    thread_t    thread;
    seq_t       seq;
    rob_idx_t   rob_idx;
    uop_class_e uop_class;
    insn_t      insn;
    xlen_t      pc;
    xlen_t      pred_npc;
    reg_class_e src1_class;
    preg_t      src1;
    reg_class_e src2_class;
    preg_t      src2;
    reg_class_e dst_class;
    preg_t      dst;
    sq_idx_t    sq_idx;
  } issue_uop_t;

  typedef struct packed {
    logic       valid;
    issue_uop_t uop;
  } issue_t;

  // Completion report from an execution unit or the LSU
  typedef struct packed {
    logic       valid;
    thread_t    thread;
    seq_t       seq;
    rob_idx_t   rob_idx;
    logic       exception;
    cause_t     cause;
    logic       refetch;
    logic       mispredict;
    xlen_t      target;
    reg_class_e dst_class;
    preg_t      dst;
  } cpl_t;

  typedef struct packed {
    logic         valid;
    thread_t      thread;
    seq_t         seq;
    load_status_e status;
  } load_status_t;

  // Load status applied by the replay unit in S+5 of the load, registered
  typedef struct packed {
    logic         valid;
    thread_t      thread;
    seq_t         seq;
    rob_idx_t     rob_idx;
    load_status_e status;
    poison_t      poison;
  } replay_apply_t;

  // Retire slot
  typedef struct packed {
    logic       valid;
    thread_t    thread;
    logic       trap;
    logic       intr;
    cause_t     cause;
    insn_t      insn;
    xlen_t      pc;
    xlen_t      npc;
    reg_class_e rd_class;
    areg_t      rd;
    xlen_t      rd_wdata;
    logic       store;
  } retire_t;

  typedef struct packed {
    logic       valid;
    reg_class_e rclass;
    preg_t      preg;
  } rf_read_t;

  // Status port, per thread
  typedef struct packed {
    thread_state_e state;
    logic [RobCountW-1:0] rob_count;
    logic [QueueCountW-1:0] iq0_count;
    logic [QueueCountW-1:0] iq1_count;
    logic [QueueCountW-1:0] mq_count;
    logic [QueueCountW-1:0] fq_count;
    logic [PregW:0] int_regs;
    logic [PregW:0] fp_regs;
    logic [31:0] retired;
    logic [31:0] issued;
    logic [31:0] replayed;
    logic replay_throttled;
    logic miss_throttled;
  } thread_status_t;

  // Wakeup bus
  typedef struct packed {
    logic       valid;
    reg_class_e rclass;
    preg_t      tag;
    thread_t    thread;
    seq_t       seq;
    poison_t    poison;
  } wakeup_t;

  // Dispatched micro-op, written at the end of R2
  typedef struct packed {
    logic       valid;
    uop_class_e uop_class;
    port_e      port;
    xlen_t      pc;
    insn_t      insn;
    xlen_t      pred_npc;
    logic       branch;
    logic       serialize;
    logic       wfi;
    logic       exception;
    cause_t     cause;
    reg_class_e dst_class;
    areg_t      dst_arch;
    preg_t      dst;
    preg_t      dst_old;
    reg_class_e src1_class;
    preg_t      src1;
    logic       src1_ready;
    poison_t    src1_poison;
    reg_class_e src2_class;
    preg_t      src2;
    logic       src2_ready;
    poison_t    src2_poison;
    logic       has_cp;
    cp_id_t     cp_id;
    sq_idx_t    sq_idx;
  } disp_uop_t;

  typedef struct packed {
    logic                  valid;
    thread_t               thread;
    disp_uop_t [Width-1:0] slot;
  } dispatch_t;

  // Sequence and ROB index given to each dispatched slot
  typedef struct packed {
    seq_t [Width-1:0]     seq;
    rob_idx_t [Width-1:0] rob_idx;
  } rob_alloc_t;

  // Register release by commit or walk-back
  typedef struct packed {
    logic       valid;
    reg_class_e rclass;
    preg_t      preg;
  } preg_release_t;

  // One walk-back step: undo the mapping of one micro-op
  typedef struct packed {
    logic       valid;
    reg_class_e rclass;
    areg_t      arch;
    preg_t      old_preg;
    preg_t      new_preg;
  } walk_slot_t;

  // Slot 0 is the youngest entry of the step
  typedef struct packed {
    logic                   valid;
    thread_t                thread;
    walk_slot_t [Width-1:0] slot;
  } walk_t;

  typedef struct packed {
    logic    valid;
    thread_t thread;
    cp_id_t  cp_id;
  } restore_t;

  typedef struct packed {
    logic   valid;
    cp_id_t cp_id;
  } cp_release_t;

  typedef struct packed {
    logic    valid;
    sq_idx_t sq_idx;
  } sq_rewind_t;

  // Shared resources with a per-thread minimum and cap
  localparam int unsigned NumResources = 7;
  localparam int unsigned ShareW = 9;

  typedef enum logic [2:0] {
    ResRob    = 3'd0,
    ResIq0    = 3'd1,
    ResIq1    = 3'd2,
    ResMq     = 3'd3,
    ResFq     = 3'd4,
    ResIntReg = 3'd5,
    ResFpReg  = 3'd6
  } resource_e;

  typedef logic [ShareW-1:0] share_count_t;

  typedef struct packed {
    share_count_t minimum;
    share_count_t cap;
  } share_t;

  typedef share_t [NumResources-1:0] thread_shares_t;

  // Age limit of the rename choice
  localparam int unsigned RenameAgeW = 8;

  typedef logic [RenameAgeW-1:0] rename_age_t;

  // Software control of one thread
  typedef struct packed {
    logic  park;
    logic  wake;
    logic  kill;
    logic  start;
    xlen_t start_pc;
  } thread_ctrl_t;

  // Helpers
  function automatic share_count_t resource_pool(resource_e resource);
    unique case (resource)
      ResRob:    return share_count_t'(RobEntries);
      ResIq0:    return share_count_t'(Iq0Entries);
      ResIq1:    return share_count_t'(Iq1Entries);
      ResMq:     return share_count_t'(MqEntries);
      ResFq:     return share_count_t'(FqEntries);
      ResIntReg: return share_count_t'(IntSpare);
      default:   return share_count_t'(FpSpare);
    endcase
  endfunction

  // Dynamic-mode reset share: an eighth of the pool as minimum, the rest of the pool as cap
  function automatic share_t share_reset(resource_e resource);
    share_t share;
    share.minimum = resource_pool(resource) >> 3;
    share.cap = resource_pool(resource) - share_count_t'(NumThreads - 1) * share.minimum;
    return share;
  endfunction

  // Static-mode share: a quarter of the pool as both minimum and cap
  function automatic share_t share_static(resource_e resource);
    share_t share;
    share.minimum = resource_pool(resource) >> 2;
    share.cap = resource_pool(resource) >> 2;
    return share;
  endfunction

  function automatic port_e queue_first_port(queue_e queue);
    unique case (queue)
      QueueIq0: return PortAlu0;
      QueueIq1: return PortAlu1;
      QueueMq:  return PortLoad;
      default:  return PortFp;
    endcase
  endfunction

  function automatic queue_e port_queue(port_e port);
    unique case (port)
      PortAlu0, PortAluBr: return QueueIq0;
      PortAlu1, PortMdu:   return QueueIq1;
      PortLoad, PortStore: return QueueMq;
      default:             return QueueFq;
    endcase
  endfunction

  // Position of a in the window that starts at base (wrap-safe age)
  function automatic seq_t seq_offset(seq_t a, seq_t base);
    return a - base;
  endfunction

  // A flush kills seq when it is at or younger than the boundary
  /* verilator lint_off UNUSEDSIGNAL */  // the all flag does not change the rule
  function automatic logic seq_killed(flush_t flush, seq_t seq);
    seq_t distance;
    distance = seq - flush.boundary;
    return flush.valid && !distance[SeqW-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
