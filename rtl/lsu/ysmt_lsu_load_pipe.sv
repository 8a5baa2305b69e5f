// Load-store unit load pipeline

`include "ysmt_assert.svh"

module ysmt_lsu_load_pipe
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
    input  lsu_load_req_t                  load_i,
    input  lsu_flush_t    [NumThreads-1:0] flush_i,
    output lsu_status_t                    load_status_o,
    output lsu_cpl_t                       load_cpl_o,
    output lsu_cpl_t                       late_cpl_o,

    // Load queue
    input  load_replay_t                  replay_i,
    output load_issue_t                   issue_o,
    output load_mark_t                    mark_o,
    output load_finish_t                  finish_o,
    output line_search_t                  line_search_o,
    input  logic                          line_search_hit_i,
    input  lq_vec_t      [NumThreads-1:0] hold_fence_i,
    input  lq_vec_t      [NumThreads-1:0] hold_careful_i,

    // Store queue
    output store_search_t store_search_o,
    input  store_match_t  store_match_i,
    output thread_t       forward_thread_o,
    output sq_entry_t     forward_entry_o,
    input  xlen_t         forward_data_i,
    input  byte_mask_t    forward_mask_i,

    // Data cache
    output dc_read_req_t  dc_read_o,
    input  dc_read_resp_t dc_read_i
);

  // Memory range as 64-bit bounds
  localparam xlen_t RangeBase = XLen'(MemBase);
  localparam xlen_t RangeLimit = XLen'(MemLimit);

  // Load in flight between two stages
  typedef struct packed {
    logic       valid;
    logic       port;
    logic       live;
    thread_t    thread;
    lq_entry_t  entry;
    seq_t       seq;
    rob_idx_t   rob_idx;
    lq_idx_t    lq_idx;
    sq_idx_t    sq_idx;
    reg_class_e dst_class;
    preg_t      dst;
    paddr_t     addr;
    size_e      size;
    logic       zero_extend;
    logic       fp;
    byte_mask_t mask;
    logic       exception;
    cause_t     cause;
  } stage_t;

  // Result of M carried into W
  typedef struct packed {
    logic      read;
    logic      parked;
    logic      forward;
    sq_entry_t source;
    logic      refetch;
  } lookup_t;

  stage_t m_q;
  stage_t m_d;
  // W keeps the whole record of M, whose search fields it no longer needs
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t w_q;
  /* verilator lint_on UNUSEDSIGNAL */
  stage_t w_d;
  lookup_t lookup_q;
  lookup_t lookup_d;
  dc_read_req_t read_q;
  dc_read_req_t read_d;

  // A: take the new load, or the picked load when the port is free
  logic take_port;
  logic take_replay;
  xlen_t address;
  size_e size;
  logic misaligned;
  logic out_of_range;
  logic kill_a;

  assign take_port   = load_i.valid;
  assign take_replay = !load_i.valid && replay_i.valid;

  // Add base and offset, then check alignment and range
  always_comb begin
    if (take_port) begin
      address = load_i.base + load_offset(load_i.insn);
      size = access_size(load_i.insn);
    end else begin
      address = XLen'(replay_i.fields.addr);
      size = replay_i.fields.size;
    end
    misaligned   = !access_aligned(address[WordOffsetW-1:0], size);
    out_of_range = address < RangeBase || address >= RangeLimit;
  end

  always_comb begin
    m_d = '0;
    m_d.valid = take_port || take_replay;
    m_d.port = take_port;
    m_d.addr = address[PaddrW-1:0];
    m_d.size = size;
    m_d.mask = lane_mask(address[PaddrW-1:0], size);
    if (take_port) begin
      m_d.thread = load_i.thread;
      m_d.entry = load_i.lq_idx[LqEntryW-1:0];
      m_d.seq = load_i.seq;
      m_d.rob_idx = load_i.rob_idx;
      m_d.lq_idx = load_i.lq_idx;
      m_d.sq_idx = load_i.sq_idx;
      m_d.dst_class = load_i.dst_class;
      m_d.dst = load_i.dst;
      m_d.zero_extend = load_unsigned(load_i.insn);
      m_d.fp = load_fp(load_i.insn);
      m_d.exception = misaligned || out_of_range;
      m_d.cause = misaligned ? CauseLoadMisaligned : CauseLoadAccess;
    end else begin
      m_d.thread = replay_i.thread;
      m_d.entry = replay_i.entry;
      m_d.seq = replay_i.fields.seq;
      m_d.rob_idx = replay_i.fields.rob_idx;
      m_d.lq_idx = {replay_i.fields.wrap, replay_i.entry};
      m_d.sq_idx = replay_i.fields.sq_idx;
      m_d.dst_class = replay_i.fields.dst_class;
      m_d.dst = replay_i.fields.dst;
      m_d.zero_extend = replay_i.fields.zero_extend;
      m_d.fp = replay_i.fields.fp;
    end
    kill_a   = flush_kills(flush_i[m_d.thread], m_d.seq);
    m_d.live = m_d.valid && !kill_a;
  end

  // Write the entry and register the cache read
  assign issue_o = '{
          valid: m_d.live,
          port: take_port,
          thread: m_d.thread,
          entry: m_d.entry,
          rob_idx: m_d.rob_idx,
          dst_class: m_d.dst_class,
          dst: m_d.dst,
          addr: m_d.addr,
          size: m_d.size,
          zero_extend: m_d.zero_extend,
          fp: m_d.fp,
          mask: m_d.mask
      };

  // A port load killed in A still reads, so that its status is a real answer
  assign read_d = '{
          valid: m_d.valid && !m_d.exception && (m_d.live || m_d.port),
          thread: m_d.thread,
          addr: m_d.addr,
          size: m_d.size
      };

  // M: search the older stores and the younger loads of the thread
  logic live_m;
  logic hold_fence;
  logic hold_careful;
  park_reason_e reason;
  logic park;
  logic forward;

  assign live_m = m_q.live && !flush_kills(flush_i[m_q.thread], m_q.seq);

  assign store_search_o = '{
          valid: m_q.valid && !m_q.exception,
          thread: m_q.thread,
          bound: m_q.sq_idx,
          word: addr_word(m_q.addr),
          mask: m_q.mask
      };

  assign line_search_o = '{
          valid: m_q.valid && !m_q.exception,
          thread: m_q.thread,
          lq_idx: m_q.lq_idx,
          line: addr_line(m_q.addr)
      };

  // Park on a fence, on careful mode or on a partial overlap, else forward or read
  always_comb begin
    hold_fence   = hold_fence_i[m_q.thread][m_q.entry];
    hold_careful = hold_careful_i[m_q.thread][m_q.entry];
    if (hold_fence) begin
      reason = ParkFence;
    end else if (hold_careful) begin
      reason = ParkCareful;
    end else if (store_match_i.overlap && !store_match_i.full) begin
      reason = ParkOverlap;
    end else begin
      reason = ParkNone;
    end
    park = !m_q.exception && reason != ParkNone;
    forward = !m_q.exception && !park && store_match_i.overlap && store_match_i.full;
  end

  assign mark_o = '{
          valid: m_q.valid && live_m && !m_q.exception,
          thread: m_q.thread,
          entry: m_q.entry,
          park: park,
          reason: reason,
          wait_store: store_match_i.entry,
          forwarded: forward,
          source: store_match_i.idx
      };

  always_comb begin
    w_d = m_q;
    w_d.live = m_q.valid && live_m;
    lookup_d = '{
        read: read_q.valid,
        parked: park,
        forward: forward,
        source: store_match_i.entry,
        refetch: line_search_hit_i && !park
    };
  end

  // W: take the cache answer or the forwarded word
  logic live_w;
  load_finish_e outcome;
  load_status_e status;
  logic complete;
  xlen_t word;
  xlen_t shifted;
  xlen_t result;

  assign live_w = w_q.live && !flush_kills(flush_i[w_q.thread], w_q.seq);
  assign forward_thread_o = w_q.thread;
  assign forward_entry_o = lookup_q.source;

  always_comb begin
    outcome = FinishPerformed;
    status  = LoadHit;
    if (w_q.exception) begin
      outcome = FinishFault;
    end else if (lookup_q.parked) begin
      status = LoadMiss;
    end else if (!lookup_q.forward) begin
      unique case (dc_read_i.answer)
        CacheDone: outcome = FinishPerformed;
        CacheMiss: begin
          outcome = FinishMiss;
          status  = LoadMiss;
        end
        CacheBusy: begin
          outcome = FinishBusy;
          status  = LoadMiss;
        end
        CacheConflict: begin
          outcome = w_q.port ? FinishRetry : FinishRequeue;
          status  = LoadConflict;
        end
        default:   outcome = FinishFault;
      endcase
    end
    complete = w_q.valid && live_w && !lookup_q.parked &&
        (outcome == FinishPerformed || outcome == FinishFault);
  end

  assign finish_o = '{
          valid: w_q.valid && live_w && !lookup_q.parked,
          thread: w_q.thread,
          entry: w_q.entry,
          outcome: outcome
      };

  // Merge the forwarded bytes, shift the load's bytes down and extend them
  always_comb begin
    for (int lane = 0; lane < WordBytes; lane++) begin
      word[8*lane+:8] = lookup_q.forward && forward_mask_i[lane] ? forward_data_i[8*lane+:8] :
          dc_read_i.data[8*lane+:8];
    end
    shifted = word >> {w_q.addr[WordOffsetW-1:0], 3'b000};
    unique case (w_q.size)
      Size1:
      result = w_q.zero_extend ? XLen'(shifted[7:0]) : {{(XLen - 8) {shifted[7]}}, shifted[7:0]};
      Size2:
      result = w_q.zero_extend ? XLen'(shifted[15:0]) : {{(XLen - 16) {shifted[15]}},
                                                                   shifted[15:0]};
      Size4: begin
        if (w_q.fp) begin
          result = {{(XLen - 32) {1'b1}}, shifted[31:0]};
        end else begin
          result = w_q.zero_extend ? XLen'(shifted[31:0]) : {{(XLen - 32) {shifted[31]}},
                                                               shifted[31:0]};
        end
      end
      default: result = shifted;
    endcase
  end

  // Present the status of a port load and the completion of a surviving load
  lsu_cpl_t completion;

  always_comb begin
    completion = '{
        valid: complete,
        thread: w_q.thread,
        seq: w_q.seq,
        rob_idx: w_q.rob_idx,
        exception: outcome == FinishFault,
        cause: w_q.exception ? w_q.cause : outcome == FinishFault ? CauseLoadAccess : '0,
        refetch: outcome == FinishPerformed && lookup_q.refetch,
        dst_class: w_q.dst_class,
        dst: w_q.dst,
        data: outcome == FinishPerformed ? result : '0
    };
    load_cpl_o = '0;
    late_cpl_o = '0;
    if (w_q.port) begin
      load_cpl_o = completion;
    end else begin
      late_cpl_o = completion;
    end
  end

  assign load_status_o = '{
          valid: w_q.valid && w_q.port,
          thread: w_q.thread,
          seq: w_q.seq,
          status: status
      };

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_q <= '0;
      w_q <= '0;
      lookup_q <= '0;
      read_q <= '0;
    end else begin
      m_q <= m_d;
      w_q <= w_d;
      lookup_q <= lookup_d;
      read_q <= read_d;
    end
  end

  assign dc_read_o = read_q;

  // Assertions
`ifndef SYNTHESIS
  `YSMT_ASSERT(ReadAnswerOnce, dc_read_i.valid == (w_q.valid && lookup_q.read))
  `YSMT_ASSERT(ReadAnswerKnown, dc_read_i.valid |-> dc_read_i.answer <= CacheError)

  // Follow every port load to its status two cycles later
  logic [1:0] port_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_seen_q <= '0;
    end else begin
      port_seen_q <= {port_seen_q[0], load_i.valid};
    end
  end

  `YSMT_ASSERT(StatusForEveryPortLoad, port_seen_q[1] == load_status_o.valid)
  `YSMT_ASSERT(OneCompletionPort, !(load_cpl_o.valid && late_cpl_o.valid))
  `YSMT_ASSERT(LateOnlyFromEntry, late_cpl_o.valid |-> !w_q.port)
  `YSMT_ASSERT(
      HitCompletes,
      load_status_o.valid && load_status_o.status == LoadHit && live_w |-> load_cpl_o.valid)
  `YSMT_ASSERT(ForwardSameThread, lookup_q.forward && w_q.valid |-> forward_thread_o == w_q.thread)
  `YSMT_ASSERT(ReplayOnlyOnFreePort, take_replay |-> !load_i.valid)
  `YSMT_ASSERT(FpLoadSize, load_i.valid && load_fp(load_i.insn) |-> access_size(load_i.insn
                           ) inside {Size4, Size8})
`endif

endmodule
