// Age guard choice rule proof

module age_guard_rule (
    input logic       clk_i,
    input logic [7:0] eligible_code_i,
    input logic       mode_static_i,
    input logic [1:0] pick_i
);

  localparam int unsigned NumThreads = 4;
  localparam int unsigned AgeW = 9;

  typedef logic [AgeW-1:0] age_t;

  // Limit held from the first cycle on, free within 1..255
  logic [7:0] limit_q;

  always_ff @(posedge clk_i) begin
    limit_q <= limit_q;
  end

  always_comb begin
    assume (limit_q != 8'd0);
  end

  // Choice state, reset to zero
  age_t [NumThreads-1:0] age_q = '0;
  logic [NumThreads-1:0][2:0] counted_q = '0;
  logic [1:0] pointer_q = '0;

  // Decode each thread as not eligible, eligible over or eligible under its ROB minimum
  logic [NumThreads-1:0] eligible;
  logic [NumThreads-1:0] under;
  logic [NumThreads-1:0] aged;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      eligible[thread] = eligible_code_i[2*thread+:2] == 2'd1 || eligible_code_i[2*thread+:2] == 2'd2;
      under[thread] = eligible_code_i[2*thread+:2] == 2'd2;
      aged[thread] = eligible[thread] && age_q[thread] >= AgeW'(limit_q);
    end
  end

  // Choose by age among aged threads, else by pointer or free choice
  logic [1:0] winner;
  logic winner_aged;

  always_comb begin
    logic found;
    logic [1:0] candidate;
    winner = pick_i;
    winner_aged = aged != '0;
    found = 1'b0;
    for (int step = 0; step < NumThreads; step++) begin
      candidate = pointer_q + 2'(step);
      if (winner_aged) begin
        if (aged[candidate] && (!found || age_q[candidate] > age_q[winner])) begin
          winner = candidate;
          found  = 1'b1;
        end
      end else if (mode_static_i && eligible[candidate] && !found) begin
        winner = candidate;
        found  = 1'b1;
      end
    end
  end

  always_comb begin
    if (eligible != '0 && !winner_aged && !mode_static_i) begin
      assume (eligible[pick_i]);
    end
  end

  // Count passes and counted cycles
  always_ff @(posedge clk_i) begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (eligible != '0 && under[thread] && winner != 2'(thread)) begin
        age_q[thread] <= age_q[thread] + AgeW'(1);
        counted_q[thread] <= winner_aged ? counted_q[thread] + 3'd1 : 3'd0;
      end else begin
        age_q[thread] <= '0;
        counted_q[thread] <= '0;
      end
    end
    if (eligible != '0) begin
      pointer_q <= winner + 2'd1;
    end
  end

  // Bounds of the interface chapter and the invariants that carry them
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      int unsigned older;
      older = 0;
      for (int other = 0; other < NumThreads; other++) begin
        if (other != thread && age_q[other] >= age_q[thread]) begin
          older++;
        end
      end

      // Passed over at most A + 3 times in a row
      assert (32'(age_q[thread]) <= 32'(limit_q) + NumThreads - 1);

      // At most three counted cycles in a row
      assert (counted_q[thread] <= 3'(NumThreads - 1));

      // Each pass after a thread is aged uses up one thread at least as old
      if (age_q[thread] >= AgeW'(limit_q)) begin
        assert (32'(age_q[thread]) - 32'(limit_q) + older <= NumThreads - 2);
      end

      // Each counted cycle uses up one thread at least as old
      assert (32'(counted_q[thread]) + older <= NumThreads - 1);
    end
  end

  // Reach the bounds, with the limit chosen by the solver
  always_comb begin
    cover (limit_q == 8'd3 && age_q[0] == AgeW'(5));
    cover (limit_q == 8'd1 && counted_q[0] == 3'd3);
    cover (limit_q == 8'd4 && counted_q[0] == 3'd3);
  end

endmodule
