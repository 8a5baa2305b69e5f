// Thread choice and group admission

`include "ysmt_assert.svh"

module ysmt_dispatch
  import ysmt_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Front-end channels
    input  logic    [NumThreads-1:0]            fe_valid_i,
    input  count_t  [NumThreads-1:0]            fe_count_i,
    input  fe_uop_t [NumThreads-1:0][Width-1:0] fe_group_i,
    output count_t  [NumThreads-1:0]            fe_accept_o,

    // Occupancy, thread state and mode
    input thread_mask_t                                   thread_block_i,
    input logic         [NumThreads-1:0][  RobCountW-1:0] rob_count_i,
    input logic         [           2:0][QueueCountW-1:0] alu_port_load_i,
    input flush_t       [NumThreads-1:0]                  flush_i,
    input logic                                           mode_static_i,

    // Age guard
    input share_count_t [NumThreads-1:0] rob_minimum_i,
    input rename_age_t                   rename_age_i,

    // Allowances of this R1 and room in the next one
    input count_t [NumThreads-1:0]                rob_allow_i,
    input count_t [NumThreads-1:0]                int_allow_i,
    input count_t [NumThreads-1:0]                fp_allow_i,
    input count_t [NumThreads-1:0]                store_allow_i,
    input count_t [NumThreads-1:0][NumQueues-1:0] queue_allow_i,
    input logic   [NumThreads-1:0]                rob_room_i,
    input logic   [NumThreads-1:0]                int_room_i,
    input logic   [NumThreads-1:0]                fp_room_i,
    input logic   [NumThreads-1:0]                store_room_i,
    input logic   [NumThreads-1:0][NumQueues-1:0] queue_room_i,

    // Admitted group in R1
    output logic                    r1_valid_o,
    output thread_t                 r1_thread_o,
    output count_t                  r1_count_o,
    output fe_uop_t [    Width-1:0] r1_uop_o,
    output port_e   [    Width-1:0] r1_port_o,
    output logic    [    Width-1:0] r1_int_dst_o,
    output logic    [    Width-1:0] r1_fp_dst_o,
    output count_t                  r1_int_alloc_o,
    output count_t                  r1_fp_alloc_o,
    output count_t                  r1_store_o,
    output count_t  [NumQueues-1:0] r1_queue_o
);

  localparam int unsigned NumAluPorts = 3;
  localparam int unsigned InflightW = RobCountW + 1;

  // Equal loads go to ALU0, then ALU1, then ALU/BR
  localparam int unsigned AluTieRank[NumAluPorts] = '{0, 2, 1};

  typedef logic [InflightW-1:0] inflight_t;

  // Ages carry one bit over the limit, so that they never saturate while the guard's bound holds
  localparam int unsigned AgeW = RenameAgeW + 1;

  typedef logic [AgeW-1:0] age_t;

  // Cycles a thread cut short by an allowance waits at most for room for the rest of its group
  localparam int unsigned WaitLimit = Width - 1;
  localparam int unsigned WaitW = $clog2(WaitLimit + 1);

  // Units the rest of a cut group needs
  typedef struct packed {
    count_t                 rob;
    count_t                 int_regs;
    count_t                 fp_regs;
    count_t [NumQueues-1:0] queue_entries;
    count_t                 store;
  } rest_t;

  // Per-thread allowances of 0 to Width units
  typedef struct packed {
    count_t                 rob;
    count_t                 int_regs;
    count_t                 fp_regs;
    count_t [NumQueues-1:0] queue_entries;
    count_t                 store;
    logic                   serial;
  } allow_t;

  // Resources with room for at least one more unit next cycle
  typedef struct packed {
    logic                 rob;
    logic                 int_regs;
    logic                 fp_regs;
    logic [NumQueues-1:0] queue_entries;
    logic                 store;
    logic                 serial;
  } room_t;

  // Resources one micro-op needs
  typedef struct packed {
    logic                 int_dst;
    logic                 fp_dst;
    logic                 store;
    logic                 branch;
    logic                 serialize;
    logic                 alu;
    logic [NumQueues-1:0] queue_entries;
  } need_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The decode helpers take whole structs and read a few fields of each
  function automatic port_e uop_port(fe_uop_t uop, port_e alu_port);
    port_e port;
    if (uop.exception || uop.uop_class == UopNone) begin
      port = PortNone;
    end else if (uop.serialize || uop.wfi) begin
      port = PortAluBr;
    end else begin
      unique case (uop.uop_class)
        UopAlu:         port = alu_port;
        UopBranch:      port = PortAluBr;
        UopMul, UopDiv: port = PortMdu;
        UopLoad:        port = PortLoad;
        UopStore:       port = PortStore;
        UopFp:          port = PortFp;
        default:        port = PortNone;
      endcase
    end
    return port;
  endfunction

  function automatic need_t uop_need(fe_uop_t uop, port_e port);
    need_t need;
    need.int_dst = !uop.exception && uop.dst_class == RegInt && uop.dst != '0;
    need.fp_dst = !uop.exception && uop.dst_class == RegFp;
    need.store = !uop.exception && uop.uop_class == UopStore;
    need.branch = !uop.exception && uop.branch;
    need.serialize = !uop.exception && (uop.serialize || uop.wfi);
    need.alu = port == PortAlu0 || port == PortAluBr || port == PortAlu1;
    need.queue_entries = '0;
    if (port != PortNone) begin
      need.queue_entries[port_queue(port)] = 1'b1;
    end
    return need;
  endfunction

  // A micro-op with these needs fits where every needed resource has room
  function automatic logic need_fits(need_t need, room_t room);
    logic fits;
    fits = room.rob;
    fits &= !need.int_dst || room.int_regs;
    fits &= !need.fp_dst || room.fp_regs;
    fits &= !need.store || room.store;
    fits &= !need.serialize || room.serial;
    for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
      fits &= !need.queue_entries[queue_id] || room.queue_entries[queue_id];
    end
    return fits;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Chosen thread, R2 summary, ALU order, pointers
  logic sel_valid_q;
  thread_t sel_thread_q;
  thread_t rotate_q;
  thread_mask_t serial_allow_q;
  port_e [NumAluPorts-1:0] alu_order_q;
  port_e [NumAluPorts-1:0] alu_order_d;
  port_e [NumThreads-1:0][NumAluPorts-1:0] own_order_q;
  port_e [NumThreads-1:0][NumAluPorts-1:0] own_order_d;
  logic r2_valid_q;
  thread_t r2_thread_q;
  count_t r2_count_q;
  count_t [NumAluPorts-1:0] r2_alu_q;
  thread_mask_t serial_q;

  // Read the chosen thread's group
  thread_t r1_thread;
  fe_uop_t [Width-1:0] group;
  logic [Width-1:0] present;
  logic r1_enable;

  assign r1_thread = sel_thread_q;
  assign group = fe_group_i[r1_thread];
  assign r1_enable = sel_valid_q && fe_valid_i[r1_thread] && !thread_block_i[r1_thread] &&
      !flush_i[r1_thread].valid;

  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      present[slot] = r1_enable && (32'(fe_count_i[r1_thread]) > slot);
    end
  end

  // Pick the thread's own ALU order in static mode
  port_e [NumAluPorts-1:0] bind_order;

  assign bind_order = mode_static_i ? own_order_q[r1_thread] : alu_order_q;

  // Bind ports, ALU micro-ops in the precomputed order
  port_e [Width-1:0] port;
  need_t [Width-1:0] need;
  logic [Width-1:0][1:0] alu_after;

  always_comb begin
    int unsigned alu_index;
    alu_index = 0;
    for (int slot = 0; slot < Width; slot++) begin
      port[slot] = uop_port(group[slot], bind_order[alu_index]);
      need[slot] = uop_need(group[slot], port[slot]);
      if (group[slot].uop_class == UopAlu && !group[slot].exception && !group[slot].serialize &&
          !group[slot].wfi) begin
        alu_index = (alu_index == NumAluPorts - 1) ? 0 : alu_index + 1;
      end
      alu_after[slot] = 2'(alu_index);
    end
  end

  // Admit the longest prefix that fits the registered allowances
  allow_t allow;
  logic [Width-1:0] fit;
  logic [Width-1:0] fit_allow;
  logic [Width-1:0] accept;
  count_t accept_count;

  always_comb begin
    allow.rob = rob_allow_i[r1_thread];
    allow.int_regs = int_allow_i[r1_thread];
    allow.fp_regs = fp_allow_i[r1_thread];
    allow.queue_entries = queue_allow_i[r1_thread];
    allow.store = store_allow_i[r1_thread];
    allow.serial = serial_allow_q[r1_thread];
  end

  always_comb begin
    count_t int_sum;
    count_t fp_sum;
    count_t store_sum;
    count_t branch_sum;
    count_t [NumQueues-1:0] queue_sum;
    int_sum = '0;
    fp_sum = '0;
    store_sum = '0;
    branch_sum = '0;
    queue_sum = '0;
    for (int slot = 0; slot < Width; slot++) begin
      int_sum = int_sum + count_t'(need[slot].int_dst);
      fp_sum = fp_sum + count_t'(need[slot].fp_dst);
      store_sum = store_sum + count_t'(need[slot].store);
      branch_sum = branch_sum + count_t'(need[slot].branch);
      fit_allow[slot] = count_t'(slot + 1) <= allow.rob && int_sum <= allow.int_regs &&
          fp_sum <= allow.fp_regs && store_sum <= allow.store;
      for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
        queue_sum[queue_id] = queue_sum[queue_id] + count_t'(need[slot].queue_entries[queue_id]);
        fit_allow[slot] &= queue_sum[queue_id] <= allow.queue_entries[queue_id];
      end
      fit[slot] = present[slot] && fit_allow[slot] && branch_sum <= count_t'(1);
      if (slot == 0) begin
        fit[slot] &= !need[slot].serialize || allow.serial;
      end else begin
        fit[slot] &= !need[slot].serialize && !need[0].serialize;
      end
    end
  end

  always_comb begin
    logic prefix;
    prefix = 1'b1;
    accept_count = '0;
    for (int slot = 0; slot < Width; slot++) begin
      prefix = prefix && fit[slot];
      accept[slot] = prefix;
      accept_count = accept_count + count_t'(prefix);
    end
  end

  // Mark the admitted length, one bit per length from 0 to Width
  logic [Width:0] admit_length;

  always_comb begin
    for (int length = 0; length <= Width; length++) begin
      admit_length[length] = 1'b1;
      if (length > 0) begin
        admit_length[length] &= accept[length-1];
      end
      if (length < Width) begin
        admit_length[length] &= !accept[length];
      end
    end
  end

  // Count what the admitted prefix takes
  count_t take_int;
  count_t take_fp;
  count_t take_store;
  count_t [NumQueues-1:0] take_queue;
  count_t [NumAluPorts-1:0] take_alu;

  always_comb begin
    take_int = '0;
    take_fp = '0;
    take_store = '0;
    take_queue = '0;
    take_alu = '0;
    for (int slot = 0; slot < Width; slot++) begin
      if (accept[slot]) begin
        take_int = take_int + count_t'(need[slot].int_dst);
        take_fp = take_fp + count_t'(need[slot].fp_dst);
        take_store = take_store + count_t'(need[slot].store);
        for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
          take_queue[queue_id] = take_queue[queue_id] + count_t'(need[slot].queue_entries[queue_id]);
        end
        for (int alu = 0; alu < NumAluPorts; alu++) begin
          take_alu[alu] = take_alu[alu] + count_t'(port[slot] == port_e'(alu));
        end
      end
    end
  end

  // Outputs of R1
  assign r1_valid_o = accept_count != '0;
  assign r1_thread_o = r1_thread;
  assign r1_count_o = accept_count;
  assign r1_uop_o = group;
  assign r1_port_o = port;
  assign r1_int_alloc_o = take_int;
  assign r1_fp_alloc_o = take_fp;
  assign r1_store_o = take_store;
  assign r1_queue_o = take_queue;

  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      r1_int_dst_o[slot] = need[slot].int_dst;
      r1_fp_dst_o[slot]  = need[slot].fp_dst;
    end
    fe_accept_o = '0;
    fe_accept_o[r1_thread] = accept_count;
  end

  // Compare ALU port loads with the R2 group before the R1 group is known
  typedef logic signed [QueueCountW+2:0] load_diff_t;
  typedef logic signed [WidthCountW+1:0] small_diff_t;

  small_diff_t [NumAluPorts-1:0][NumAluPorts-1:0] load_diff;

  always_comb begin
    load_diff_t diff;
    for (int alu = 0; alu < NumAluPorts; alu++) begin
      for (int other = 0; other < NumAluPorts; other++) begin
        diff = load_diff_t'(alu_port_load_i[alu]) + load_diff_t'(r2_alu_q[alu]) -
            load_diff_t'(alu_port_load_i[other]) - load_diff_t'(r2_alu_q[other]);

        // Saturate past the largest difference the R1 group can make
        if (diff > load_diff_t'(Width)) begin
          load_diff[alu][other] = small_diff_t'(Width + 1);
        end else if (diff < -load_diff_t'(Width)) begin
          load_diff[alu][other] = -small_diff_t'(Width + 1);
        end else begin
          load_diff[alu][other] = small_diff_t'(diff);
        end
      end
    end
  end

  // Order the ALU ports for the next group, lowest load first
  always_comb begin
    small_diff_t take_diff;
    int unsigned position;
    alu_order_d = alu_order_q;
    for (int alu = 0; alu < NumAluPorts; alu++) begin
      position = 0;
      for (int other = 0; other < NumAluPorts; other++) begin
        take_diff = small_diff_t'(take_alu[other]) - small_diff_t'(take_alu[alu]);
        if (load_diff[alu][other] > take_diff || (load_diff[alu][other] == take_diff &&
                                                  AluTieRank[other] < AluTieRank[alu])) begin
          position++;
        end
      end
      alu_order_d[position] = port_e'(alu);
    end
  end

  // Find whether ALU1 leads either order after every length the R1 group can have
  // The next micro-op's queue then waits only for a select by the admitted length, instead of
  // the count and compares of the admitted ALU micro-ops.
  localparam int unsigned Alu1 = int'(PortAlu1);

  count_t [Width:0][NumAluPorts-1:0] prefix_alu;
  logic [Width:0] alu1_first_after;
  logic [Width:0] own_alu1_first_after;

  always_comb begin
    small_diff_t take_diff;
    count_t [NumAluPorts-1:0] taken;
    taken = '0;
    prefix_alu[0] = '0;
    for (int length = 1; length <= Width; length++) begin
      for (int alu = 0; alu < NumAluPorts; alu++) begin
        taken[alu] = taken[alu] + count_t'(port[length-1] == port_e'(alu));
      end
      prefix_alu[length] = taken;
    end
    for (int length = 0; length <= Width; length++) begin
      alu1_first_after[length] = 1'b1;
      for (int other = 0; other < NumAluPorts; other++) begin
        take_diff = small_diff_t'(prefix_alu[length][other]) -
            small_diff_t'(prefix_alu[length][Alu1]);
        if (load_diff[Alu1][other] > take_diff || (load_diff[Alu1][other] == take_diff &&
                                                   AluTieRank[other] < AluTieRank[Alu1])) begin
          alu1_first_after[length] = 1'b0;
        end
      end
      own_alu1_first_after[length] = own_order_q[r1_thread][0] == PortAlu1;
      if (length > 0) begin
        own_alu1_first_after[length] = own_order_q[r1_thread][alu_after[length-1]] == PortAlu1;
      end
    end
  end

  // Rotate the admitting thread's own order past its admitted ALU micro-ops
  logic [1:0] own_advance;

  always_comb begin
    int unsigned source;
    source = 0;
    own_advance = '0;
    for (int slot = 0; slot < Width; slot++) begin
      if (accept[slot]) begin
        own_advance = alu_after[slot];
      end
    end
    own_order_d = own_order_q;
    if (r1_valid_o) begin
      for (int position = 0; position < NumAluPorts; position++) begin
        source = position + 32'(own_advance);
        if (source >= NumAluPorts) begin
          source = source - NumAluPorts;
        end
        own_order_d[r1_thread][position] = own_order_q[r1_thread][source];
      end
    end
  end

  // Serializing micro-ops need an empty thread and nothing in R1 or R2
  thread_mask_t serial_allow_d;
  room_t [NumThreads-1:0] room_d;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      serial_allow_d[thread] = rob_count_i[thread] == '0 &&
          !(r2_valid_q && r2_thread_q == ThreadW'(thread)) &&
          !(r1_valid_o && r1_thread == ThreadW'(thread));
    end
  end

  // Gather next-cycle room
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      room_d[thread].rob = rob_room_i[thread];
      room_d[thread].int_regs = int_room_i[thread];
      room_d[thread].fp_regs = fp_room_i[thread];
      room_d[thread].queue_entries = queue_room_i[thread];
      room_d[thread].store = store_room_i[thread];
      room_d[thread].serial = serial_allow_d[thread];
    end
  end

  // Track serializing micro-ops until they retire
  thread_mask_t serial_set;
  thread_mask_t serial_d;

  always_comb begin
    serial_set = '0;
    if (accept[0] && need[0].serialize) begin
      serial_set[r1_thread] = 1'b1;
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      serial_d[thread] = serial_set[thread] || (serial_q[thread] && !(rob_count_i[thread] == '0 &&
          !(r2_valid_q && r2_thread_q == ThreadW'(thread))));
    end
  end

  // Predict the next micro-op of a fully taken group from the needs of the group
  need_t group_need;

  always_comb begin
    group_need = '0;
    for (int slot = 0; slot < Width; slot++) begin
      if (accept[slot]) begin
        group_need = group_need | need[slot];
      end
    end
  end

  // Hold back a thread whose group an allowance cut short, so that it returns with a larger group
  logic cut_short;
  count_t cut_rob;
  count_t cut_int;
  count_t cut_fp;
  count_t cut_store;
  count_t [NumQueues-1:0] cut_queue;
  logic [NumThreads-1:0][WaitW-1:0] wait_q;
  logic [NumThreads-1:0][WaitW-1:0] wait_d;
  rest_t [NumThreads-1:0] rest_q;
  rest_t [NumThreads-1:0] rest_d;
  thread_mask_t rest_fits;

  always_comb begin
    cut_short = 1'b0;
    for (int slot = 0; slot < Width; slot++) begin
      if (32'(accept_count) == slot && present[slot] && !fit_allow[slot]) begin
        cut_short = 1'b1;
      end
    end
    cut_rob = '0;
    cut_int = '0;
    cut_fp = '0;
    cut_store = '0;
    cut_queue = '0;
    for (int slot = 0; slot < Width; slot++) begin
      if (present[slot] && !accept[slot]) begin
        cut_rob = cut_rob + count_t'(1);
        cut_int = cut_int + count_t'(need[slot].int_dst);
        cut_fp = cut_fp + count_t'(need[slot].fp_dst);
        cut_store = cut_store + count_t'(need[slot].store);
        for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
          cut_queue[queue_id] = cut_queue[queue_id] + count_t'(need[slot].queue_entries[queue_id]);
        end
      end
    end
  end

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      rest_fits[thread] = rob_allow_i[thread] >= rest_q[thread].rob &&
          int_allow_i[thread] >= rest_q[thread].int_regs &&
          fp_allow_i[thread] >= rest_q[thread].fp_regs &&
          store_allow_i[thread] >= rest_q[thread].store;
      for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
        rest_fits[thread] &= queue_allow_i[thread][queue_id] >= rest_q[thread].queue_entries[queue_id];
      end
      rest_d[thread] = rest_q[thread];
      wait_d[thread] = '0;
      if (wait_q[thread] > WaitW'(1) && !rest_fits[thread] && !flush_i[thread].valid) begin
        wait_d[thread] = wait_q[thread] - WaitW'(1);
      end
      if (r1_valid_o && r1_thread == ThreadW'(thread) && cut_short) begin
        wait_d[thread] = WaitW'(WaitLimit);
        rest_d[thread].rob = cut_rob;
        rest_d[thread].int_regs = cut_int;
        rest_d[thread].fp_regs = cut_fp;
        rest_d[thread].store = cut_store;
        rest_d[thread].queue_entries = cut_queue;
      end
    end
  end

  // Check each thread's next micro-op against next-cycle allowances
  thread_mask_t eligible;

  // Select the leading ALU port of each thread by the admitted length
  logic [NumThreads-1:0] alu1_first;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      alu1_first[thread] = |(admit_length & alu1_first_after);
      if (mode_static_i) begin
        alu1_first[thread] = own_order_q[thread][0] == PortAlu1;
        if (r1_thread == ThreadW'(thread)) begin
          alu1_first[thread] = |(admit_length & own_alu1_first_after);
        end
      end
    end
  end

  // Fit the next micro-op to both ALU queues and select by the leading ALU port last
  always_comb begin
    fe_uop_t first;
    logic known;
    logic fits_iq0;
    logic fits_iq1;
    for (int thread = 0; thread < NumThreads; thread++) begin
      first = fe_group_i[thread][0];
      known = 1'b1;
      if (r1_valid_o && r1_thread == ThreadW'(thread)) begin
        known = accept_count < fe_count_i[thread];
        for (int slot = 1; slot < Width; slot++) begin
          if (32'(accept_count) == slot) begin
            first = group[slot];
          end
        end
      end
      fits_iq0 = known ? need_fits(uop_need(first, uop_port(first, PortAlu0)), room_d[thread]) :
          need_fits(group_need, room_d[thread]);
      fits_iq1 = known ? need_fits(uop_need(first, uop_port(first, PortAlu1)), room_d[thread]) :
          need_fits(group_need, room_d[thread]);
      eligible[thread] = fe_valid_i[thread] && fe_count_i[thread] != '0 &&
          !thread_block_i[thread] && !flush_i[thread].valid && !serial_d[thread] &&
          wait_d[thread] == '0 && (alu1_first[thread] ? fits_iq1 : fits_iq0);
    end
  end

  // Compare micro-ops in flight of every pair before the R1 group is known
  inflight_t [NumThreads-1:0] inflight;
  logic [NumThreads-1:0][NumThreads-1:0] diff_over;
  logic [NumThreads-1:0][NumThreads-1:0] diff_under;
  count_t [NumThreads-1:0][NumThreads-1:0] diff_low;

  always_comb begin
    logic signed [InflightW:0] diff;
    for (int thread = 0; thread < NumThreads; thread++) begin
      inflight[thread] = inflight_t'(rob_count_i[thread]);
      if (r2_valid_q && r2_thread_q == ThreadW'(thread)) begin
        inflight[thread] = inflight[thread] + inflight_t'(r2_count_q);
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int other = 0; other < NumThreads; other++) begin
        diff = $signed({1'b0, inflight[other]}) - $signed({1'b0, inflight[thread]});
        diff_over[thread][other] = diff > $signed((InflightW + 1)'(Width));
        diff_under[thread][other] = diff < 0;
        diff_low[thread][other] = count_t'(diff);
      end
    end
  end

  // Age guard state, updated from the previous cycle's choice
  // The guard never reads this cycle's choice, so it adds only a priority select on flags to
  // the choice path. The order of two aged threads is registered one choice ahead, because
  // both were passed over at the last choice and their ages grew by one together.
  thread_mask_t under;
  thread_mask_t passable_d;
  thread_mask_t passable_q;
  thread_mask_t passed;
  thread_mask_t aged;
  thread_mask_t aged_d;
  thread_mask_t aged_q;
  age_t [NumThreads-1:0] age_d;
  age_t [NumThreads-1:0] age_q;
  logic [NumThreads-1:0][NumThreads-1:0] older_d;
  logic [NumThreads-1:0][NumThreads-1:0] older_q;

  // Compare micro-ops in flight with the ROB minimum, the R1 group late
  always_comb begin
    logic signed [InflightW+1:0] gap;
    count_t r1_here;
    for (int thread = 0; thread < NumThreads; thread++) begin
      gap = $signed((InflightW + 2)'(rob_minimum_i[thread])) -
          $signed((InflightW + 2)'(inflight[thread]));
      r1_here = (r1_thread == ThreadW'(thread)) ? accept_count : '0;
      under[thread] = gap > $signed((InflightW + 2)'(r1_here));
    end
  end

  assign passable_d = eligible & under;

  // Count choices that passed each thread over
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      passed[thread] = passable_q[thread] && sel_thread_q != ThreadW'(thread);
      age_d[thread]  = '0;
      if (passed[thread]) begin
        age_d[thread] = (age_q[thread] == '1) ? age_q[thread] : age_q[thread] + AgeW'(1);
      end

      // Aged at the next choice if passed over at this one as well
      aged_d[thread] = rename_age_i != '0 &&
          age_d[thread] >= AgeW'(rename_age_i) - AgeW'(1);
      aged[thread] = aged_q[thread] && passed[thread];
    end
  end

  // Order every pair by age for the next choice
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int other = 0; other < NumThreads; other++) begin
        older_d[thread][other] = age_d[thread] > age_d[other];
      end
    end
  end

  // Compare every difference with every length the R1 group can have
  logic [NumThreads-1:0][NumThreads-1:0][Width:0] low_above;
  logic [NumThreads-1:0][NumThreads-1:0][Width:0] low_equal;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int other = 0; other < NumThreads; other++) begin
        for (int length = 0; length <= Width; length++) begin
          low_above[thread][other][length] = diff_low[thread][other] > count_t'(length);
          low_equal[thread][other][length] = diff_low[thread][other] == count_t'(length);
        end
      end
    end
  end

  // Add the R1 group as a small count, then choose the eligible thread with the fewest
  // The R1 cases need no valid bit, because an empty group gives the result of the last case.
  logic [NumThreads-1:0][NumThreads-1:0] prefer;
  thread_mask_t winner;
  thread_t choice;

  always_comb begin
    int unsigned distance[NumThreads];
    logic fewer;
    logic same;
    logic above;
    logic equal;
    for (int thread = 0; thread < NumThreads; thread++) begin
      distance[thread] = (ThreadW'(thread) >= rotate_q) ? thread - 32'(rotate_q) :
          thread + NumThreads - 32'(rotate_q);
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int other = 0; other < NumThreads; other++) begin
        above = 1'b0;
        equal = 1'b0;
        if (r1_thread == ThreadW'(thread)) begin
          above = |(admit_length & low_above[thread][other]);
          equal = |(admit_length & low_equal[thread][other]);
          fewer = diff_over[thread][other] || (!diff_under[thread][other] && above);
          same  = !diff_over[thread][other] && !diff_under[thread][other] && equal;
        end else if (r1_thread == ThreadW'(other)) begin
          above = |(admit_length & low_above[other][thread]);
          equal = |(admit_length & low_equal[other][thread]);
          fewer = diff_under[other][thread] || (!diff_over[other][thread] && !above && !equal);
          same  = !diff_over[other][thread] && !diff_under[other][thread] && equal;
        end else begin
          fewer = !diff_under[thread][other] &&
              (diff_over[thread][other] || diff_low[thread][other] != '0);
          same = !diff_over[thread][other] && !diff_under[thread][other] &&
              diff_low[thread][other] == '0;
        end
        prefer[thread][other] = distance[thread] <= distance[other];
        if (!mode_static_i && !aged[thread] && !aged[other]) begin
          prefer[thread][other] = fewer || (same && prefer[thread][other]);
        end else if (aged[thread] != aged[other]) begin
          prefer[thread][other] = aged[thread];
        end else if (aged[thread]) begin
          // Equal ages, neither older than the other, go by the pointer
          prefer[thread][other] = older_q[thread][other] ||
              (!older_q[other][thread] && prefer[thread][other]);
        end
      end
    end
    choice = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      winner[thread] = eligible[thread];
      for (int other = 0; other < NumThreads; other++) begin
        if (other != thread) begin
          winner[thread] &= !eligible[other] || prefer[thread][other];
        end
      end
      if (winner[thread]) begin
        choice = ThreadW'(thread);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_thread_q <= '0;
      rotate_q <= '0;
      serial_allow_q <= '0;
      alu_order_q <= {PortAluBr, PortAlu1, PortAlu0};
      own_order_q <= {NumThreads{{PortAluBr, PortAlu1, PortAlu0}}};
      r2_valid_q <= 1'b0;
      r2_thread_q <= '0;
      r2_count_q <= '0;
      r2_alu_q <= '0;
      serial_q <= '0;
      wait_q <= '0;
      rest_q <= '0;
      passable_q <= '0;
      age_q <= '0;
      aged_q <= '0;
      older_q <= '0;
    end else begin
      sel_valid_q  <= eligible != '0;
      sel_thread_q <= choice;
      if (eligible != '0) begin
        rotate_q <= (32'(choice) == NumThreads - 1) ? '0 : choice + ThreadW'(1);
      end
      serial_allow_q <= serial_allow_d;
      alu_order_q <= alu_order_d;
      own_order_q <= own_order_d;
      r2_valid_q <= r1_valid_o;
      r2_thread_q <= r1_thread;
      r2_count_q <= accept_count;
      r2_alu_q <= take_alu;
      serial_q <= serial_d;
      wait_q <= wait_d;
      rest_q <= rest_d;
      passable_q <= passable_d;
      age_q <= age_d;
      aged_q <= aged_d;
      older_q <= older_d;
    end
  end

  // Assertions
  `YSMT_ASSERT(AcceptWithinPresented, accept_count <= fe_count_i[r1_thread])
  `YSMT_ASSERT(AcceptOnlyValid, r1_valid_o |-> fe_valid_i[r1_thread])
  `YSMT_ASSERT(
      AcceptWithinAllowance,
      accept_count <= allow.rob && take_int <= allow.int_regs && take_fp <= allow.fp_regs && take_store <= allow.store)
  `YSMT_ASSERT(OneWinner, $onehot0(winner))
  `YSMT_ASSERT(SerialAlone, r1_valid_o && need[0].serialize |-> accept_count == count_t'(1))

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread_check
    `YSMT_ASSERT(AcceptOnlyChosen,
                 fe_accept_o[thread] != '0 |-> sel_valid_q && sel_thread_q == ThreadW'(thread))
    `YSMT_ASSERT(NoAcceptOnFlush, flush_i[thread].valid |-> fe_accept_o[thread] == '0)
  end

  for (genvar queue_id = 0; queue_id < NumQueues; queue_id++) begin : gen_queue_check
    `YSMT_ASSERT(QueueWithinAllowance, take_queue[queue_id] <= allow.queue_entries[queue_id])
  end

  // Age guard: aged threads go first, and no thread waits past the limit plus one pass per thread
  `YSMT_ASSERT(AgedGoesFirst, (eligible & aged) != '0 |-> aged[choice])
  `YSMT_ASSERT(PassedAfterChoice, passable_q != '0 |-> sel_valid_q)

  // Among aged threads the one passed over longest goes first
  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_aged_check
    `YSMT_ASSERT(AgedOldestFirst,
                 eligible[thread] && aged[thread] && aged[choice] |-> age_d[choice] >= age_d[thread])
  end

  // The partition unit subtracts the R2 queue counts without looking at the R2 valid bit
  `YSMT_ASSERT(IdleCountsZero,
               !r1_valid_o |-> accept_count == '0 && take_int == '0 && take_fp == '0 &&
               take_store == '0 && take_queue == '0)

`ifndef SYNTHESIS
  // Cycles since the age limit last changed, saturating
  // The counter restarts a cycle after the change, so the check also needs an unchanged limit.
  localparam int unsigned SteadyCycles = 8;

  logic [3:0] limit_steady_q;
  rename_age_t limit_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_steady_q <= '0;
      limit_last_q   <= '0;
    end else begin
      limit_last_q <= rename_age_i;
      if (rename_age_i != limit_last_q) begin
        limit_steady_q <= '0;
      end else if (limit_steady_q != '1) begin
        limit_steady_q <= limit_steady_q + 4'd1;
      end
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_age_check
    `YSMT_ASSERT(AgeWithinBound,
                 rename_age_i != '0 && rename_age_i == limit_last_q &&
                 32'(limit_steady_q) >= SteadyCycles |->
                 32'(age_d[thread]) <= 32'(rename_age_i) + NumThreads - 1)
  end
`endif

  `YSMT_COVER(ChosenNothingAdmitted, sel_valid_q && !r1_valid_o)
  `YSMT_COVER(AgedChosen, (eligible & aged) != '0 && !$onehot(eligible))
  `YSMT_COVER(AgedPassedOver, $countones(eligible & aged) > 1)
  `YSMT_COVER(FullGroup, accept_count == count_t'(Width))

endmodule
