// Retire stream check against the reference logs

`include "ysmt_assert.svh"

// The report helpers take whole retire slots and use only some of their fields
/* verilator lint_off UNUSEDSIGNAL */

module ysmt_tb_compare
  import ysmt_pkg::*;
#(
    parameter int unsigned ProgressEvery = 1000,
    parameter int unsigned HistoryDepth  = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input retire_t [NumRetireSlots-1:0] retire_i,

    output logic        [NumThreads-1:0] active_o,
    output logic        [NumThreads-1:0] done_o,
    output int unsigned                  error_count_o
);

  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;

  typedef struct packed {
    logic       trap;
    xlen_t      pc;
    insn_t      insn;
    xlen_t      npc;
    reg_class_e rd_class;
    areg_t      rd;
    xlen_t      value;
    cause_t     cause;
  } expected_t;

  expected_t expected[NumThreads][$];
  retire_t history[NumThreads][$];
  logic [NumThreads-1:0] active;
  logic quiet;
  int unsigned position_q[NumThreads];
  logic [NumThreads-1:0] failed_q;
  logic [NumThreads-1:0] unchecked;
  logic [NumThreads-1:0] restart;
  int unsigned error_count_q;
  int unsigned log_errors;
  longint unsigned cycle_q;

  // Read the reference log of every thread with a program
  initial begin
    string stem;
    quiet = $test$plusargs("compare_quiet");
    log_errors = 0;
    error_count_q = 0;
    unchecked = '0;
    restart = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      active[thread] = $value$plusargs($sformatf("program%0d=%%s", thread), stem);
      if (active[thread]) read_log(thread, {stem, ".commit"});
    end
  end

  // End the comparison of a thread that the testbench kills
  function automatic void stop_checking(int unsigned thread);
    if (!unchecked[thread]) begin
      $display("[compare] cycle %0d: thread %0d no longer compared after %0d of %0d entries",
               cycle_q, thread, position_q[thread], expected[thread].size());
    end
    unchecked[thread] = 1'b1;
  endfunction

  // Compare a started thread again from its first reference entry
  // The request is taken at the next clock edge, before the retire slots of that cycle.
  function automatic void restart_checking(int unsigned thread);
    $display("[compare] cycle %0d: thread %0d compared again from its first reference entry",
             cycle_q, thread);
    restart[thread] = 1'b1;
  endfunction

  task automatic read_log(int unsigned thread, string path);
    int file;
    string line;
    string kind;
    string rd_class;
    expected_t entry;
    int fields;
    int unsigned rd;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("[compare] ERROR: thread %0d: cannot open %s", thread, path);
      log_errors++;
      return;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      xlen_t pc;
      logic [31:0] insn;
      xlen_t npc;
      xlen_t value;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;

      // Read into plain variables, because Verilator cannot scan into struct fields
      fields = $sscanf(line, "%s %h %h %h", kind, pc, insn, npc);
      if (fields != 4) begin
        $display("[compare] ERROR: %s: cannot parse '%s'", path, line);
        log_errors++;
        continue;
      end
      entry = '0;
      entry.pc = pc;
      entry.insn = insn;
      entry.npc = npc;
      if (kind == "T") begin
        fields = $sscanf(line, "%s %h %h %h %d", kind, pc, insn, npc, rd);
        entry.trap = 1'b1;
        entry.cause = cause_t'(rd);
      end else begin
        fields = $sscanf(line, "%s %h %h %h %s %d %h", kind, pc, insn, npc, rd_class, rd, value);
        entry.rd = areg_t'(rd);
        entry.value = value;
        entry.rd_class = (rd_class == "x") ? RegInt : (rd_class == "f") ? RegFp : RegNone;
      end
      expected[thread].push_back(entry);
    end
    $fclose(file);
    $display("[compare] thread %0d: %0d reference entries from %s", thread,
             expected[thread].size(), path);
  endtask

  function automatic string class_letter(reg_class_e rclass);
    unique case (rclass)
      RegInt:  return "x";
      RegFp:   return "f";
      default: return "-";
    endcase
  endfunction

  function automatic string describe(retire_t retired);
    string text;
    if (retired.trap) begin
      text = $sformatf(
          "pc %h insn %h npc %h trap cause %0d",
          retired.pc,
          retired.insn,
          retired.npc,
          retired.cause
      );
      if (retired.intr) text = {text, " (interrupt)"};
      return text;
    end
    text = $sformatf(
        "pc %h insn %h npc %h rd %s%0d = %h",
        retired.pc,
        retired.insn,
        retired.npc,
        class_letter(
            retired.rd_class
        ),
        retired.rd,
        retired.rd_wdata
    );
    if (retired.store) text = {text, " store"};
    return text;
  endfunction

  function automatic string describe_expected(expected_t entry);
    if (entry.trap) begin
      return $sformatf("pc %h insn %h npc %h trap cause %0d", entry.pc, entry.insn, entry.npc,
                       entry.cause);
    end
    return $sformatf(
        "pc %h insn %h npc %h rd %s%0d = %h",
        entry.pc,
        entry.insn,
        entry.npc,
        entry.rd_class == RegFp ? "f" : entry.rd_class == RegInt ? "x" : "-",
        entry.rd,
        entry.value
    );
  endfunction

  // Compare one retired instruction with its reference entry
  function automatic string difference(retire_t retired, expected_t entry);
    logic is_store;
    if (retired.intr) return "unexpected interrupt";
    if (retired.trap != entry.trap) return "trap flag";
    if (retired.pc != entry.pc) return "pc";
    if (retired.insn != entry.insn) return "instruction";
    if (retired.npc != entry.npc) return "next pc";
    if (entry.trap) begin
      if (retired.cause != entry.cause) return "cause";
      if (retired.rd_class != RegNone) return "destination of a trap";
      return "";
    end
    is_store = entry.insn[6:0] == OpStore || entry.insn[6:0] == OpStoreFp;
    if (retired.store != is_store) return "store flag";
    if (entry.rd_class == RegNone) begin
      if (!(retired.rd_class == RegNone || (retired.rd_class == RegInt && retired.rd == '0))) begin
        return "destination";
      end
      if (retired.rd_wdata != '0) return "value without destination";
      return "";
    end
    if (retired.rd_class != entry.rd_class || retired.rd != entry.rd) return "destination";
    if (retired.rd_wdata != entry.value) return "value";
    return "";
  endfunction

  // Errors are counted across resets, so the check uses a plain always block.
  // Mismatches are printed rather than raised with $error, which would stop the
  // simulation before the testbench reports.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        position_q[thread] <= 0;
        history[thread].delete();
        unchecked[thread] = 1'b0;
        restart[thread] = 1'b0;
      end
      failed_q <= '0;
      cycle_q  <= 0;
    end else begin
      int unsigned position[NumThreads];
      logic [NumThreads-1:0] failed;
      int unsigned errors;
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        position[thread] = position_q[thread];
      end
      failed = failed_q;
      errors = error_count_q;

      // Start the comparison of a started thread again
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        if (!restart[thread]) continue;
        position[thread] = 0;
        history[thread].delete();
        unchecked[thread] = 1'b0;
        restart[thread] = 1'b0;
      end

      for (int unsigned slot = 0; slot < NumRetireSlots; slot++) begin
        retire_t retired;
        int unsigned thread;
        retired = retire_i[slot];
        thread  = int'(retired.thread);
        if (!retired.valid || failed[thread] || unchecked[thread]) continue;

        // The reference has no interrupts, so one ends the comparison of its thread
        if (retired.intr && active[thread]) begin
          stop_checking(thread);
          continue;
        end

        // Retire of a thread without a program
        if (!active[thread]) begin
          $display("[compare] ERROR: cycle %0d: thread %0d has no program but retires %s", cycle_q,
                   thread, describe(retired));
          failed[thread] = 1'b1;
          errors++;
          continue;
        end

        // Only the spin jump may retire after the end
        if (position[thread] >= expected[thread].size()) begin
          expected_t last;
          last = expected[thread][expected[thread].size()-1];
          if (retired.pc != last.pc + 4 || retired.trap) begin
            $display(
                "[compare] ERROR: cycle %0d: thread %0d retires past the end of its program: %s",
                cycle_q, thread, describe(retired));
            failed[thread] = 1'b1;
            errors++;
          end
          continue;
        end

        // Report the first mismatch with the instructions before it
        begin
          string problem;
          expected_t entry;
          entry   = expected[thread][position[thread]];
          problem = difference(retired, entry);
          if (problem != "") begin
            $display("[compare] ERROR: cycle %0d: thread %0d mismatch in %s at reference entry %0d",
                     cycle_q, thread, problem, position[thread]);
            for (int index = 0; index < history[thread].size(); index++) begin
              $display("[compare]   retired  %s", describe(history[thread][index]));
            end
            $display("[compare]   expected %s", describe_expected(entry));
            $display("[compare]   seen     %s", describe(retired));
            failed[thread] = 1'b1;
            errors++;
            continue;
          end
        end

        history[thread].push_back(retired);
        if (history[thread].size() > HistoryDepth) void'(history[thread].pop_front());
        position[thread]++;
        if (!quiet && position[thread] % ProgressEvery == 0) begin
          $display("[compare] cycle %0d: thread %0d matched %0d of %0d", cycle_q, thread,
                   position[thread], expected[thread].size());
        end
        if (position[thread] == expected[thread].size()) begin
          $display("[compare] cycle %0d: thread %0d matched all %0d reference entries", cycle_q,
                   thread, position[thread]);
        end
      end

      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        position_q[thread] <= position[thread];
      end
      failed_q <= failed;
      error_count_q <= errors;
      cycle_q <= cycle_q + 1;
    end
  end

  always_comb begin
    active_o = active;
    error_count_o = error_count_q + log_errors;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      done_o[thread] = active[thread] && !failed_q[thread] && expected[thread].size() > 0 &&
          (position_q[thread] == expected[thread].size() || unchecked[thread]) &&
          !restart[thread];
    end
  end

  final begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (active[thread]) begin
        if (failed_q[thread]) begin
          $display("[compare] thread %0d: %0d of %0d reference entries matched, FAILED", thread,
                   position_q[thread], expected[thread].size());
        end else begin
          $display("[compare] thread %0d: %0d of %0d reference entries matched", thread,
                   position_q[thread], expected[thread].size());
        end
      end
    end
  end

  // Retire slots are packed and belong to one thread
  for (genvar slot = 1; slot < NumRetireSlots; slot++) begin : gen_slot_checks
    `YSMT_ASSERT(SlotsPacked, !retire_i[slot].valid || retire_i[slot-1].valid)
    `YSMT_ASSERT(SlotsOneThread,
                 !retire_i[slot].valid || retire_i[slot].thread == retire_i[0].thread)
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
