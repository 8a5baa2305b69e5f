// Load-store unit store pipeline

`include "ysmt_assert.svh"

module ysmt_lsu_store_pipe
  import ysmt_lsu_pkg::*;
#(
    parameter paddr_t MemBase  = DefaultMemBase,
    parameter paddr_t MemLimit = DefaultMemLimit
) (
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Core side
    input  lsu_store_req_t                  store_i,
    input  lsu_dispatch_t                   dispatch_i,
    input  lsu_flush_t     [NumThreads-1:0] flush_i,
    output lsu_cpl_t                        store_cpl_o,

    // Load completions, for careful mode
    input lsu_cpl_t load_cpl_i,
    input lsu_cpl_t late_cpl_i,

    // Queues
    output store_write_t write_o,
    output load_search_t load_search_o,
    input  logic         load_search_hit_i,
    output thread_mask_t careful_o
);

  // Memory range as 64-bit bounds
  localparam xlen_t RangeBase = XLen'(MemBase);
  localparam xlen_t RangeLimit = XLen'(MemLimit);

  typedef struct packed {
    logic       valid;
    logic       live;
    thread_t    thread;
    seq_t       seq;
    rob_idx_t   rob_idx;
    lq_idx_t    lq_idx;
    sq_idx_t    sq_idx;
    word_addr_t word;
    byte_mask_t mask;
    logic       exception;
    cause_t     cause;
    logic       refetch;
  } stage_t;

  // Careful mode of one thread
  typedef enum logic [1:0] {
    CarefulOff      = 2'd0,
    CarefulArmed    = 2'd1,
    CarefulFlushed  = 2'd2,
    CarefulTracking = 2'd3
  } careful_state_e;

  stage_t m_q;
  stage_t m_d;
  // W keeps the whole record of M, whose search fields it no longer needs
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t w_q;
  /* verilator lint_on UNUSEDSIGNAL */
  stage_t w_d;

  // A: add base and offset, check alignment and range, write the entry
  xlen_t address;
  size_e size;
  logic misaligned;
  logic out_of_range;
  logic [WordOffsetW-1:0] offset;
  byte_mask_t mask;
  xlen_t lanes;

  always_comb begin
    address = store_i.base + store_offset(store_i.insn);
    size = access_size(store_i.insn);
    offset = address[WordOffsetW-1:0];
    misaligned = !access_aligned(offset, size);
    out_of_range = address < RangeBase || address >= RangeLimit;
    mask = lane_mask(address[PaddrW-1:0], size);
    for (int lane = 0; lane < WordBytes; lane++) begin
      lanes[8*lane+:8] = {8{mask[lane]}};
    end
    m_d = '{
        valid: store_i.valid,
        live: store_i.valid && !flush_kills(flush_i[store_i.thread], store_i.seq),
        thread: store_i.thread,
        seq: store_i.seq,
        rob_idx: store_i.rob_idx,
        lq_idx: store_i.lq_idx,
        sq_idx: store_i.sq_idx,
        word: addr_word(address[PaddrW-1:0]),
        mask: mask,
        exception: misaligned || out_of_range,
        cause: misaligned ? CauseStoreMisaligned : CauseStoreAccess,
        refetch: 1'b0
    };
  end

  assign write_o = '{
          valid: m_d.live,
          thread: m_d.thread,
          entry: m_d.sq_idx[SqEntryW-1:0],
          faulted: m_d.exception,
          word: m_d.word,
          mask: m_d.mask,
          data: (store_i.data << {offset, 3'b000}) & lanes
      };

  // M: search the younger loads that read or have read the bytes
  logic live_m;

  assign live_m = m_q.live && !flush_kills(flush_i[m_q.thread], m_q.seq);

  assign load_search_o = '{
          valid: m_q.valid && !m_q.exception,
          thread: m_q.thread,
          bound: m_q.lq_idx,
          sq_idx: m_q.sq_idx,
          word: m_q.word,
          mask: m_q.mask
      };

  always_comb begin
    w_d = m_q;
    w_d.live = m_q.valid && live_m;
    w_d.refetch = load_search_hit_i && !m_q.exception;
  end

  // W: complete the store
  logic live_w;

  assign live_w = w_q.live && !flush_kills(flush_i[w_q.thread], w_q.seq);

  assign store_cpl_o = '{
          valid: w_q.valid && live_w,
          thread: w_q.thread,
          seq: w_q.seq,
          rob_idx: w_q.rob_idx,
          exception: w_q.exception,
          cause: w_q.exception ? w_q.cause : '0,
          refetch: w_q.refetch,
          dst_class: RegNone,
          dst: '0,
          data: '0
      };

  // Careful mode: record the oldest refetched micro-op of the thread and end the mode once a
  // flush has killed it and the first load or store dispatched after that flush has completed
  careful_state_e [NumThreads-1:0] careful_q;
  careful_state_e [NumThreads-1:0] careful_d;
  seq_t [NumThreads-1:0] recorded_q;
  seq_t [NumThreads-1:0] recorded_d;

  // Check whether sequence number a is older than b
  function automatic logic seq_older(seq_t a, seq_t b);
    seq_t distance;
    distance = b - a;
    return distance != '0 && 32'(distance) < SeqHalf;
  endfunction

  always_comb begin
    lsu_cpl_t [2:0] reports;
    logic refetched;
    seq_t refetch_seq;
    logic dispatched;
    seq_t first_seq;
    logic performed;
    reports = {store_cpl_o, late_cpl_i, load_cpl_i};
    for (int thread = 0; thread < NumThreads; thread++) begin
      careful_d[thread] = careful_q[thread];
      recorded_d[thread] = recorded_q[thread];

      // Take the oldest refetch reported this cycle
      refetched = 1'b0;
      refetch_seq = '0;
      performed = 1'b0;
      for (int port = 0; port < 3; port++) begin
        if (reports[port].valid && reports[port].thread == ThreadW'(thread)) begin
          if (reports[port].refetch && (!refetched || seq_older(
                  reports[port].seq, refetch_seq
              ))) begin
            refetched   = 1'b1;
            refetch_seq = reports[port].seq;
          end
          if (!reports[port].refetch && reports[port].seq == recorded_q[thread]) begin
            performed = 1'b1;
          end
        end
      end

      // Find the first load or store of a dispatch of the thread that a flush of the same
      // cycle leaves alive
      dispatched = 1'b0;
      first_seq  = '0;
      for (int slot = DispatchWidth - 1; slot >= 0; slot--) begin
        if (dispatch_i.valid && dispatch_i.thread == ThreadW'(thread) &&
            dispatch_i.slot[slot].valid && dispatch_i.slot[slot].kind != MemFence &&
            !flush_kills(
                flush_i[thread], dispatch_i.slot[slot].seq
            )) begin
          dispatched = 1'b1;
          first_seq  = dispatch_i.slot[slot].seq;
        end
      end

      unique case (careful_q[thread])
        CarefulArmed: begin
          if (flush_kills(flush_i[thread], recorded_q[thread])) begin
            careful_d[thread] = CarefulFlushed;
          end
        end
        CarefulTracking: begin
          if (flush_kills(flush_i[thread], recorded_q[thread])) begin
            careful_d[thread] = CarefulFlushed;
          end else if (performed) begin
            careful_d[thread] = CarefulOff;
          end
        end
        default: ;
      endcase

      // Track the first load or store dispatched once the end has started
      if (careful_d[thread] == CarefulFlushed && dispatched) begin
        careful_d[thread]  = CarefulTracking;
        recorded_d[thread] = first_seq;
      end

      // A refetch arms the mode again, keeping the older recorded micro-op
      if (refetched) begin
        if (careful_d[thread] != CarefulArmed || seq_older(refetch_seq, recorded_d[thread])) begin
          recorded_d[thread] = refetch_seq;
        end
        careful_d[thread] = CarefulArmed;
      end
    end
  end

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      careful_o[thread] = careful_q[thread] != CarefulOff;
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_q <= '0;
      w_q <= '0;
      careful_q <= {NumThreads{CarefulOff}};
      recorded_q <= '0;
    end else begin
      m_q <= m_d;
      w_q <= w_d;
      careful_q <= careful_d;
      recorded_q <= recorded_d;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Follow every store to its completion unless a flush kills it
  logic [1:0] store_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_seen_q <= '0;
    end else begin
      store_seen_q <= {store_seen_q[0], store_i.valid};
    end
  end

  `YSMT_ASSERT(StoreCompletesOnce, store_cpl_o.valid |-> store_seen_q[1])
  `YSMT_ASSERT(StoreCompletesUnlessKilled,
               store_seen_q[1] && w_q.live && live_w |-> store_cpl_o.valid)
  `YSMT_ASSERT(RefetchWithoutException,
               store_cpl_o.valid && store_cpl_o.refetch |-> !store_cpl_o.exception)
  `YSMT_ASSERT(StoreNotFp, store_i.valid |-> store_i.insn[6:0] inside {OpcodeStore, OpcodeStoreFp})
`endif

endmodule
