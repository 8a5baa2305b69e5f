// Physical register free list

`include "ysmt_assert.svh"

module ysmt_free_list
  import ysmt_pkg::*;
#(
    parameter int unsigned NumPregs = NumIntPregs,
    parameter reg_class_e RegClass = RegInt,
    parameter int unsigned FirstMapped = 1,
    parameter int unsigned MappedPerThread = 31,
    parameter int unsigned NumReleases = 3 * Width
) (
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation from the head of the candidate buffer
    input  thread_t             alloc_thread_i,
    input  count_t              alloc_count_i,
    output preg_t   [Width-1:0] cand_o,
    output count_t              cand_count_o,
    output count_t              cand_count_next_o,
    output logic                cand_any_next_o,

    // Releases of this cycle, filtered by class
    input preg_release_t [NumReleases-1:0] release_i,

    // Allocation masks
    input preg_t    [         Width-1:0] mask_preg_i,
    input logic     [         Width-1:0] mask_slot_i,
    input logic     [         Width-1:0] mask_after_i,
    input logic     [NumCheckpoints-1:0] mask_thread_i,
    input logic     [NumCheckpoints-1:0] mask_new_i,
    input logic     [NumCheckpoints-1:0] mask_clear_i,
    input restore_t                      restore_i,

    // Accounting
    output logic [NumThreads-1:0][PregW:0] thread_regs_o,
    output logic [  NumPregs-1:0]          free_o
);

  localparam int unsigned BufferDepth = 2 * Width;
  localparam int unsigned BufferCountW = $clog2(BufferDepth + 1);
  localparam int unsigned TreeLeaves = 2 ** $clog2(NumPregs);
  localparam int unsigned FirstFree = FirstMapped + MappedPerThread * NumThreads;

  typedef logic [BufferCountW-1:0] buffer_count_t;
  typedef logic [NumPregs-1:0] preg_vec_t;

  typedef struct packed {
    logic  valid;
    preg_t preg;
  } cand_t;

  typedef cand_t [Width-1:0] cand_list_t;

  // Merge two sorted candidate lists, low half first
  function automatic cand_list_t merge_lists(cand_list_t low, cand_list_t high);
    cand_list_t merged;
    logic [Width:0] filled;
    filled[0] = 1'b1;
    for (int slot = 0; slot < Width; slot++) begin
      filled[slot+1] = low[slot].valid;
    end
    for (int slot = 0; slot < Width; slot++) begin
      merged[slot] = low[slot];
      for (int shift = 0; shift <= slot; shift++) begin
        if (filled[shift] && !filled[shift+1]) begin
          merged[slot] = high[slot-shift];
        end
      end
    end
    return merged;
  endfunction

  function automatic preg_vec_t preg_onehot(preg_t preg);
    return preg_vec_t'(1) << preg;
  endfunction

  function automatic thread_t [NumPregs-1:0] reset_owner();
    thread_t [NumPregs-1:0] owner;
    owner = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned index = 0; index < MappedPerThread; index++) begin
        owner[FirstMapped+thread*MappedPerThread+index] = ThreadW'(thread);
      end
    end
    return owner;
  endfunction

  // Registers above the reset mappings start free
  localparam preg_vec_t ResetFree = {NumPregs{1'b1}} << FirstFree;
  localparam thread_t [NumPregs-1:0] ResetOwner = reset_owner();

  // Buffer, available vector, masks and owners
  preg_t [BufferDepth-1:0] buffer_q;
  preg_t [BufferDepth-1:0] buffer_d;
  buffer_count_t buffer_count_q;
  buffer_count_t buffer_count_d;
  preg_vec_t available_q;
  preg_vec_t available_d;
  preg_vec_t [NumCheckpoints-1:0] mask_q;
  preg_vec_t [NumCheckpoints-1:0] mask_d;
  thread_t [NumPregs-1:0] owner_q;
  thread_t [NumPregs-1:0] owner_d;
  logic [NumThreads-1:0][PregW:0] thread_regs_q;
  logic [NumThreads-1:0][PregW:0] thread_regs_d;
  logic restore_pending_q;
  thread_t restore_thread_q;
  preg_vec_t restore_regs_q;

  // Find the four lowest available registers
  cand_list_t [2*TreeLeaves-1:1] tree;
  cand_list_t found;

  for (genvar leaf = 0; leaf < TreeLeaves; leaf++) begin : gen_leaf
    if (leaf < NumPregs) begin : gen_used
      assign tree[TreeLeaves+leaf] = cand_list_t'({available_q[leaf], PregW'(leaf)});
    end else begin : gen_pad
      assign tree[TreeLeaves+leaf] = '0;
    end
  end

  for (genvar node = 1; node < TreeLeaves; node++) begin : gen_node
    assign tree[node] = merge_lists(tree[2*node], tree[2*node+1]);
  end

  assign found = tree[1];

  // Decide how many found registers enter the buffer
  logic [Width-1:0] insert;
  count_t insert_count;
  preg_vec_t inserted;

  always_comb begin
    insert = '0;
    insert_count = '0;
    inserted = '0;
    for (int slot = 0; slot < Width; slot++) begin
      if (found[slot].valid && (32'(buffer_count_q) + 32'(slot) < BufferDepth)) begin
        insert[slot] = 1'b1;
        insert_count = insert_count + count_t'(1);
        inserted = inserted | preg_onehot(found[slot].preg);
      end
    end
  end

  // Shift out allocations, append the inserted registers
  buffer_count_t remaining;

  always_comb begin
    remaining = buffer_count_q - BufferCountW'(alloc_count_i);
    buffer_d  = buffer_q;
    for (int slot = 0; slot < BufferDepth; slot++) begin
      for (int shift = 0; shift <= Width; shift++) begin
        if (32'(alloc_count_i) == shift && slot + shift < BufferDepth) begin
          buffer_d[slot] = buffer_q[slot+shift];
        end
      end
      for (int slot_found = 0; slot_found < Width; slot_found++) begin
        if (32'(remaining) + 32'(slot_found) == slot) begin
          if (insert[slot_found]) begin
            buffer_d[slot] = found[slot_found].preg;
          end
        end
      end
    end
    buffer_count_d = remaining + BufferCountW'(insert_count);
  end

  for (genvar slot = 0; slot < Width; slot++) begin : gen_cand
    assign cand_o[slot] = buffer_q[slot];
  end

  assign cand_count_o = (buffer_count_q > BufferCountW'(Width)) ? count_t'(Width) :
      count_t'(buffer_count_q);
  assign cand_any_next_o = buffer_count_q != BufferCountW'(alloc_count_i) || insert != '0;
  assign cand_count_next_o = (buffer_count_d > BufferCountW'(Width)) ? count_t'(Width) :
      count_t'(buffer_count_d);

  // Collect the registers freed this cycle
  preg_vec_t released;
  preg_vec_t restored;
  preg_vec_t freed;

  always_comb begin
    released = '0;
    for (int index = 0; index < NumReleases; index++) begin
      if (release_i[index].valid && release_i[index].rclass == RegClass) begin
        released = released | preg_onehot(release_i[index].preg);
      end
    end
    restored = restore_i.valid ? mask_q[restore_i.cp_id] : '0;
    freed = released | restored;
  end

  assign available_d = (available_q & ~inserted) | freed;

  // Update the allocation masks
  // Every register of the group goes into the thread's masks and the registers after the
  // branch also into the new one, so two vectors serve all 24 masks instead of four ports.
  preg_vec_t group_regs;
  preg_vec_t after_regs;

  always_comb begin
    group_regs = '0;
    after_regs = '0;
    for (int slot = 0; slot < Width; slot++) begin
      if (mask_slot_i[slot]) begin
        group_regs = group_regs | preg_onehot(mask_preg_i[slot]);
        if (mask_after_i[slot]) begin
          after_regs = after_regs | preg_onehot(mask_preg_i[slot]);
        end
      end
    end
    for (int cp = 0; cp < NumCheckpoints; cp++) begin
      mask_d[cp] = (mask_q[cp] & ~freed) | ({NumPregs{mask_thread_i[cp]}} & group_regs)
                 | ({NumPregs{mask_new_i[cp]}} & after_regs);
      if (mask_clear_i[cp]) begin
        mask_d[cp] = '0;
      end
    end
  end

  // Record owners of allocated registers
  always_comb begin
    owner_d = owner_q;
    for (int slot = 0; slot < Width; slot++) begin
      if (32'(alloc_count_i) > slot) begin
        owner_d[buffer_q[slot]] = alloc_thread_i;
      end
    end
  end

  // Count destinations in flight per thread
  logic [PregW:0] restore_popcount;

  assign restore_popcount = (PregW + 1)'($countones(restore_regs_q));

  localparam int unsigned ReleaseCountW = $clog2(NumReleases + 1);

  always_comb begin
    logic [ReleaseCountW-1:0] release_count;
    for (int thread = 0; thread < NumThreads; thread++) begin
      release_count = '0;
      for (int index = 0; index < NumReleases; index++) begin
        release_count = release_count + ReleaseCountW'(release_i[index].valid &&
                                                       release_i[index].rclass == RegClass &&
                                                       owner_q[release_i[index].preg] ==
                                                       ThreadW'(thread));
      end
      thread_regs_d[thread] = thread_regs_q[thread] - (PregW + 1)'(release_count);
      if (alloc_thread_i == ThreadW'(thread)) begin
        thread_regs_d[thread] = thread_regs_d[thread] + (PregW + 1)'(alloc_count_i);
      end
      if (restore_pending_q && restore_thread_q == ThreadW'(thread)) begin
        thread_regs_d[thread] = thread_regs_d[thread] - restore_popcount;
      end
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= '0;
      buffer_count_q <= '0;
      available_q <= ResetFree;
      mask_q <= '0;
      thread_regs_q <= '0;
      restore_pending_q <= 1'b0;
      restore_thread_q <= '0;
    end else begin
      buffer_q <= buffer_d;
      buffer_count_q <= buffer_count_d;
      available_q <= available_d;
      mask_q <= mask_d;
      thread_regs_q <= thread_regs_d;
      restore_pending_q <= restore_i.valid;
      restore_thread_q <= restore_i.thread;
    end
  end

  // Owners reset to the thread that maps each register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= ResetOwner;
    end else begin
      owner_q <= owner_d;
    end
  end

  // Restored registers are counted a cycle later to keep the popcount off the mask mux
  always_ff @(posedge clk_i) begin
    restore_regs_q <= restored;
  end

  assign thread_regs_o = thread_regs_q;

  // Free registers: available or waiting in the buffer
  preg_vec_t buffered;

  always_comb begin
    buffered = '0;
    for (int slot = 0; slot < BufferDepth; slot++) begin
      if (32'(buffer_count_q) > slot) begin
        buffered = buffered | preg_onehot(buffer_q[slot]);
      end
    end
  end

  assign free_o = available_q | buffered;

  // Assertions
  `YSMT_ASSERT(BufferCountInRange, buffer_count_q <= BufferCountW'(BufferDepth))
  `YSMT_ASSERT(AllocWithinCandidates, alloc_count_i <= cand_count_o)
  `YSMT_ASSERT(BufferNotAvailable, (available_q & buffered) == '0)
  `YSMT_ASSERT(NoDoubleFree, (freed & free_o) == '0)
  `YSMT_ASSERT(RestoreNotReleased, (released & restored) == '0)
  if (FirstMapped > 0) begin : gen_pinned_check
    `YSMT_ASSERT(PinnedNeverFree, free_o[FirstMapped-1:0] == '0)
  end
  `YSMT_ASSERT_KNOWN(CandCountKnown, cand_count_o)

  for (genvar index = 0; index < NumReleases; index++) begin : gen_release_check
    `YSMT_ASSERT(ReleaseInPool,
                 release_i[index].valid && release_i[index].rclass == RegClass |->
                 32'(release_i[index].preg) + 1 > FirstMapped &&
                 32'(release_i[index].preg) < NumPregs)
    for (genvar other = index + 1; other < NumReleases; other++) begin : gen_pair
      `YSMT_ASSERT(ReleaseDistinct,
                   release_i[index].valid && release_i[index].rclass == RegClass &&
                   release_i[other].valid && release_i[other].rclass == RegClass |->
                   release_i[index].preg != release_i[other].preg)
    end
  end

  for (genvar cp = 0; cp < NumCheckpoints; cp++) begin : gen_mask_check
    `YSMT_ASSERT(MaskNeverFree, (mask_q[cp] & free_o) == '0)
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_count_check
    `YSMT_ASSERT(ThreadRegsInRange, thread_regs_q[thread] <= (PregW + 1)'(NumPregs))
  end

`ifndef SYNTHESIS
  // Shadow of the free set, kept by events only
  preg_vec_t shadow_free_q;
  preg_vec_t allocated;

  always_comb begin
    allocated = '0;
    for (int slot = 0; slot < Width; slot++) begin
      if (32'(alloc_count_i) > slot) begin
        allocated = allocated | preg_onehot(buffer_q[slot]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_free_q <= ResetFree;
    end else begin
      shadow_free_q <= (shadow_free_q & ~allocated) | freed;
    end
  end

  `YSMT_ASSERT(AllocOnlyFree, (allocated & ~shadow_free_q) == '0)
  `YSMT_ASSERT(FreeMatchesShadow, free_o == shadow_free_q)
  `YSMT_COVER(BufferFull, buffer_count_q == BufferCountW'(BufferDepth))
  `YSMT_COVER(FourAllocs, alloc_count_i == count_t'(Width))
  `YSMT_COVER(RestoreFreesMany, restore_i.valid && $countones(restored) > Width)
`endif

endmodule
