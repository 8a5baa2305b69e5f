// Parked load progress check

module ysmt_lsu_props_progress
  import ysmt_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queue state
    input load_entry_t  [NumThreads-1:0][LqEntries-1:0] lq_entries_i,
    input lq_idx_t      [NumThreads-1:0]                lq_head_i,
    input store_entry_t [NumThreads-1:0][SqEntries-1:0] sq_entries_i,
    input thread_mask_t                                 careful_i,

    // Park decisions in M and the load that enters A from its entry
    // The checker reads a few fields of the records and entries
    /* verilator lint_off UNUSEDSIGNAL */
    input load_mark_t   mark_i,
    input load_replay_t replay_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         port_busy_i
);

  localparam int unsigned ProgressLimit = 40;
  localparam int unsigned WaitW = $clog2(ProgressLimit + 2);

  typedef logic [WaitW-1:0] wait_t;

  // Remember the entry that parked in M, because it is not ready in its W cycle
  logic settle_q;
  thread_t settle_thread_q;
  lq_entry_t settle_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= 1'b0;
      settle_thread_q <= '0;
      settle_entry_q <= '0;
    end else begin
      settle_q <= mark_i.valid && mark_i.park;
      settle_thread_q <= mark_i.thread;
      settle_entry_q <= mark_i.entry;
    end
  end

  // Evaluate the park reasons from the queue state, as the interface chapter gives them
  lq_vec_t [NumThreads-1:0] ready;

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    load_entry_t load;
    store_entry_t store;
    load_entry_t other;
    logic older_fence;
    logic older_addrless;
    logic older_open;
    logic cleared;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < LqEntries; entry++) begin
        load = lq_entries_i[thread][entry];
        older_fence = 1'b0;
        older_addrless = 1'b0;
        older_open = 1'b0;
        for (int slot = 0; slot < SqEntries; slot++) begin
          store = sq_entries_i[thread][slot];
          if (store.valid && sq_before({store.wrap, sq_entry_t'(slot)}, load.sq_idx)) begin
            older_fence = older_fence || (store.fence && store.state != StorePerformed);
            older_addrless = older_addrless || (!store.fence && !store.addressed);
          end
        end
        for (int slot = 0; slot < LqEntries; slot++) begin
          other = lq_entries_i[thread][slot];
          if (other.valid && other.state != LoadDone && lq_before(
                  {other.wrap, lq_entry_t'(slot)}, {load.wrap, lq_entry_t'(entry)}
              )) begin
            older_open = 1'b1;
          end
        end
        unique case (load.reason)
          ParkFence: cleared = !older_fence;
          ParkCareful: cleared = !(careful_i[thread] && (older_addrless || older_open));
          default: cleared = load.woken;
        endcase
        ready[thread][entry] = load.valid && load.state == LoadParked && cleared &&
            !(settle_q && settle_thread_q == ThreadW'(thread) &&
              settle_entry_q == lq_entry_t'(entry));
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Follow the oldest ready load of every thread until it enters A
  lq_pick_t [NumThreads-1:0] oldest;
  lq_pick_t [NumThreads-1:0] oldest_q;
  wait_t [NumThreads-1:0] wait_count;
  wait_t [NumThreads-1:0] wait_q;
  logic [NumThreads-1:0] enters;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      oldest[thread] = lq_first(ready[thread], lq_head_i[thread][LqEntryW-1:0]);
      enters[thread] = oldest[thread].valid && replay_i.valid && !port_busy_i &&
          replay_i.thread == ThreadW'(thread) && replay_i.entry == oldest[thread].entry;
      wait_count[thread] = '0;
      if (oldest[thread].valid && oldest_q[thread] == oldest[thread]) begin
        wait_count[thread] = 32'(wait_q[thread]) > ProgressLimit ? wait_q[thread] :
            wait_q[thread] + 1'b1;
      end
    end
  end

  // A load that enters A is in flight in the next cycle, so its run ends there
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q <= '0;
      wait_q   <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        oldest_q[thread] <= enters[thread] ? '0 : oldest[thread];
      end
      wait_q <= wait_count;
    end
  end

  // Check that the oldest ready load of a thread enters A by the 40th cycle of its run
  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread
    logic late;

    assign late = oldest[thread].valid && 32'(wait_count[thread]) >= ProgressLimit &&
        !enters[thread];

    ParkedLoadProgress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !late)
    else
      $error(
          "[%0t] thread %0d: oldest ready parked load in entry %0d not in A after %0d cycles",
          $time,
          thread,
          oldest[thread].entry,
          wait_count[thread]
      );
  end

  // Measure the longest runs, and the longest time from ready to A of any load
  int unsigned ready_age[NumThreads][LqEntries];
  int unsigned longest_oldest = 0;
  int unsigned longest_ready = 0;
  int unsigned replays = 0;

  always @(posedge clk_i) begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < LqEntries; entry++) begin
        ready_age[thread][entry] <= rst_ni && ready[thread][entry] ?
            ready_age[thread][entry] + 1 : 0;
      end
      if (rst_ni && enters[thread] && 32'(wait_count[thread]) > longest_oldest) begin
        longest_oldest <= 32'(wait_count[thread]);
      end
    end
    if (rst_ni && replay_i.valid && !port_busy_i) begin
      replays <= replays + 1;
      if (ready_age[replay_i.thread][replay_i.entry] > longest_ready) begin
        longest_ready <= ready_age[replay_i.thread][replay_i.entry];
      end
    end
  end

  final
    $display(
        "[lsu_props] parked loads: %0d entered A, oldest ready in A after %0d cycles at most (limit %0d), any ready load after %0d",
        replays,
        longest_oldest,
        ProgressLimit,
        longest_ready
    );

endmodule
