// One memory micro-op of a thread's program

class tb_op;
  // Program content
  int unsigned thread;
  int unsigned index;
  access_e     kind;
  mem_kind_e   mem_kind;
  insn_t       insn;
  xlen_t       base;
  xlen_t       data;
  paddr_t      addr;
  xlen_t       full_addr;
  size_e       size;
  byte_mask_t  mask;
  reg_class_e  dst_class;
  preg_t       dst;
  int unsigned delay;
  int unsigned store_serial;

  // Identity at dispatch
  seq_t        seq;
  lq_idx_t     lq_idx;
  sq_idx_t     sq_idx;
  rob_idx_t    rob_idx;
  int unsigned dispatch_cycle;
  int unsigned ready_cycle;
  tb_op        prev_fence;
  tb_op        older_stores[$];

  // Life in the core
  bit          dispatched;
  bit          in_port;
  bit          parked;
  bit          completed;
  bit          killed;
  bit          committed;
  bit          trapped;
  int unsigned present_cycle;
  int unsigned kill_cycle;
  int unsigned wake_cycle;
  int unsigned presentations;
  int unsigned complete_cycle;
  int unsigned commit_cycle;
  bit          exception;
  cause_t      cause;
  bit          refetch;
  bit          late;
  xlen_t       result;

  // Reference view of a load: expected value and the source of each byte
  bit          expect_error;
  xlen_t       expected;
  bit          value_ok;
  string       value_note;
  bit          forwarded;
  longint      source_write[WordBytes];
  tb_op        source_store[WordBytes];
  int unsigned read_cycle;

  // Reference view of a store or fence: performed, and where in the global order
  bit          performed;
  bit          perform_error;
  int unsigned perform_cycle;
  int unsigned pass_cycle;
  longint      write_id;
  bit          released;
  int unsigned last_write;
  int unsigned wait_fill;
  int unsigned wait_since;
  int unsigned ready_from;

  // Placement by a directed scene: held ops go on their port only in cycle present_at
  bit          hold;
  int unsigned present_at;
  int unsigned commit_at;

  function new(int unsigned thread, int unsigned index);
    this.thread = thread;
    this.index = index;
    prev_fence = null;
    write_id = Unresolved;
    pass_cycle = Never;
    wake_cycle = Never;
    last_write = Never;
    perform_cycle = Never;
    present_at = Never;
  endfunction

  function bit is_load();
    return mem_kind == MemLoad;
  endfunction

  function bit is_store();
    return mem_kind == MemStore;
  endfunction

  function bit is_fence();
    return mem_kind == MemFence;
  endfunction

  function word_addr_t word();
    return addr[PaddrW-1:WordOffsetW];
  endfunction

  function line_addr_t line();
    return addr[PaddrW-1:LineOffsetW];
  endfunction

  // Byte of this store's data at lane position lane
  function byte unsigned lane_byte(int unsigned lane);
    int unsigned offset;
    offset = lane - int'(addr[WordOffsetW-1:0]);
    return byte'(data >> (8 * offset));
  endfunction

  function string name();
    return $sformatf("t%0d #%0d seq %0d %s %h", thread, index, seq, kind_name(kind), addr);
  endfunction
endclass

// Copy the program content of an op into a new op, for a run again after a flush
function automatic tb_op clone_op(tb_op from);
  tb_op op;
  op = new(from.thread, from.index);
  op.kind = from.kind;
  op.mem_kind = from.mem_kind;
  op.insn = from.insn;
  op.base = from.base;
  op.data = from.data;
  op.addr = from.addr;
  op.full_addr = from.full_addr;
  op.size = from.size;
  op.mask = from.mask;
  op.dst_class = from.dst_class;
  op.dst = from.dst;
  op.delay = from.delay;
  op.store_serial = from.store_serial;
  op.hold = from.hold;
  return op;
endfunction
