// Data cache model with memory, line presence, fills, invalidations and an external writer

class tb_cache;
  // Rates in percent per request, and latencies in cycles
  int unsigned miss_pct, busy_pct, conflict_pct, read_error_pct;
  int unsigned write_miss_pct, write_busy_pct, write_conflict_pct, write_error_pct;
  int unsigned miss_min, miss_max, busy_min, busy_max;
  int unsigned evict_permille, external_permille;
  bit          cold;

  // Memory, the write that last wrote each byte, and the writes of the last cycle
  byte unsigned mem[paddr_t];
  longint       writer[paddr_t];
  paddr_t       undo_addr[$];
  byte unsigned undo_value[$];
  longint       undo_writer[$];
  longint       write_count;

  // Lines present, fills due and the invalidation of the next cycle
  bit           present[line_addr_t];
  int unsigned  fill_cycle[$];
  line_addr_t   fill_line[$];
  bit           inval_next;
  line_addr_t   inval_next_line;
  bit           external_next;
  paddr_t       external_addr;
  size_e        external_size;
  xlen_t        external_data;

  // Write answers, fills and invalidations that a directed scene places, by cycle
  cache_answer_e placed_write[int unsigned];
  line_addr_t    placed_fill[int unsigned];
  line_addr_t    placed_inval[int unsigned];

  // Answers of the cycle being built, presented in the next cycle
  dc_read_resp_t  read_resp_next;
  dc_write_resp_t write_resp_next;
  dc_line_t       fill_now;
  dc_line_t       inval_now;

  // Counts for the report
  int unsigned reads, read_hits, read_misses, read_busy, read_conflicts, read_errors;
  int unsigned writes, write_done, write_misses, write_busy, write_conflicts, write_errors;
  int unsigned fills, invals, external_writes;

  // Hot lines, so that accesses alias often, and a spread of other lines
  paddr_t      hot_base;
  paddr_t      spread_base;
  int unsigned spread_lines;

  function new();
    miss_pct = arg("miss_pct", 5);
    busy_pct = arg("busy_pct", 2);
    conflict_pct = arg("conflict_pct", 3);
    read_error_pct = arg("read_error_pct", 0);
    write_miss_pct = arg("write_miss_pct", 3);
    write_busy_pct = arg("write_busy_pct", 2);
    write_conflict_pct = arg("write_conflict_pct", 3);
    write_error_pct = arg("write_error_pct", 0);
    miss_min = arg("miss_min", 4);
    miss_max = arg("miss_max", 30);
    busy_min = arg("busy_min", 1);
    busy_max = arg("busy_max", 8);
    evict_permille = arg("evict_permille", 10);
    external_permille = arg("external_permille", 10);
    cold = arg("cold", 0);
    hot_base = DefaultMemBase + paddr_t'(64'h1000);
    spread_base = DefaultMemBase + paddr_t'(64'h4000);
    spread_lines = 16;
  endfunction

  // Pick an address in the window, aligned to size
  function paddr_t pick_addr(size_e size, int unsigned hot_pct);
    paddr_t addr;
    int unsigned roll;
    roll = rand_below(100);
    if (roll < hot_pct) addr = hot_base + paddr_t'(rand_below(32));
    else if (roll < hot_pct + (100 - hot_pct) / 2) addr = hot_base + paddr_t'(64 + rand_below(64));
    else addr = spread_base + paddr_t'(rand_below(spread_lines) * LineBytes + rand_below(LineBytes));
    return addr & ~paddr_t'((1 << size) - 1);
  endfunction

  function bit line_present(line_addr_t line);
    if (present.exists(line)) return present[line];
    return !cold;
  endfunction

  function byte unsigned read_byte(paddr_t addr);
    if (mem.exists(addr)) return mem[addr];
    return initial_byte(addr);
  endfunction

  function longint byte_writer(paddr_t addr);
    if (writer.exists(addr)) return writer[addr];
    return 0;
  endfunction

  // Memory as it was before the writes of the last cycle; the first write of a byte holds its old value
  function byte unsigned byte_before(paddr_t addr);
    foreach (undo_addr[i]) if (undo_addr[i] == addr) return undo_value[i];
    return read_byte(addr);
  endfunction

  function longint writer_before(paddr_t addr);
    foreach (undo_addr[i]) if (undo_addr[i] == addr) return undo_writer[i];
    return byte_writer(addr);
  endfunction

  function xlen_t read_word(word_addr_t word);
    xlen_t value;
    for (int lane = 0; lane < WordBytes; lane++) value[8*lane+:8] = read_byte({word, 3'(lane)});
    return value;
  endfunction

  // Start a new cycle: forget the undo log of the cycle before last
  function void begin_cycle();
    undo_addr.delete();
    undo_value.delete();
    undo_writer.delete();
  endfunction

  // Write bytes of one word into memory as one write of the global order
  function longint write_word(word_addr_t word, byte_mask_t mask, xlen_t data);
    paddr_t addr;
    write_count++;
    for (int lane = 0; lane < WordBytes; lane++) begin
      if (!mask[lane]) continue;
      addr = {word, 3'(lane)};
      undo_addr.push_back(addr);
      undo_value.push_back(read_byte(addr));
      undo_writer.push_back(byte_writer(addr));
      mem[addr] = data[8*lane+:8];
      writer[addr] = write_count;
    end
    return write_count;
  endfunction

  // Schedule a fill unless one of the line comes in the answer cycle or later
  function void schedule_fill(line_addr_t line, int unsigned now, int unsigned latency);
    int unsigned due;
    for (int i = 0; i < fill_line.size(); i++) if (fill_line[i] == line && fill_cycle[i] >= now + 1) return;
    due = now + 1 + latency;
    fill_cycle.push_back(due);
    fill_line.push_back(line);
  endfunction

  // Answer a read request of this cycle; the answer is presented in the next cycle
  function cache_answer_e answer_read(dc_read_req_t req, int unsigned now);
    line_addr_t line;
    cache_answer_e answer;
    line = req.addr[PaddrW-1:LineOffsetW];
    reads++;
    if (chance(read_error_pct)) answer = CacheError;
    else if (chance(conflict_pct)) answer = CacheConflict;
    else if (chance(busy_pct)) answer = CacheBusy;
    else if (!line_present(line)) answer = CacheMiss;
    else if (chance(miss_pct) && !inval_next) begin
      // Evict the line now, so that the miss is real
      present[line] = 1'b0;
      inval_next = 1'b1;
      inval_next_line = line;
      answer = CacheMiss;
    end else answer = CacheDone;
    read_resp_next.valid = 1'b1;
    read_resp_next.answer = answer;
    read_resp_next.data = answer == CacheDone ? read_word(req.addr[PaddrW-1:WordOffsetW]) : xlen_t'(rand64());
    case (answer)
      CacheDone: read_hits++;
      CacheMiss: begin
        read_misses++;
        schedule_fill(line, now, rand_range(miss_min, miss_max));
      end
      CacheBusy: begin
        read_busy++;
        schedule_fill(line, now, rand_range(busy_min, busy_max));
      end
      CacheConflict: read_conflicts++;
      default: read_errors++;
    endcase
    return answer;
  endfunction

  // Answer a write request of this cycle; the caller performs a done write
  function cache_answer_e answer_write(dc_write_req_t req, int unsigned now);
    line_addr_t line;
    cache_answer_e answer;
    line = req.word[WordAddrW-1:LineOffsetW-WordOffsetW];
    writes++;
    if (chance(write_error_pct)) answer = CacheError;
    else if (chance(write_conflict_pct)) answer = CacheConflict;
    else if (chance(write_busy_pct)) answer = CacheBusy;
    else if (!line_present(line) || chance(write_miss_pct)) answer = CacheMiss;
    else answer = CacheDone;
    write_resp_next.valid = 1'b1;
    // Take a placed answer as it is, because the scene also places its fill
    if (placed_write.exists(now)) begin
      answer = placed_write[now];
      write_resp_next.answer = answer;
      if (answer == CacheMiss) write_misses++;
      return answer;
    end
    write_resp_next.answer = answer;
    case (answer)
      CacheDone: write_done++;
      CacheMiss: begin
        write_misses++;
        schedule_fill(line, now, rand_range(miss_min, miss_max));
      end
      CacheBusy: begin
        write_busy++;
        schedule_fill(line, now, rand_range(busy_min, busy_max));
      end
      CacheConflict: write_conflicts++;
      default: write_errors++;
    endcase
    return answer;
  endfunction

  // Plan the fill, invalidation and external write of the next cycle
  function void plan_next(int unsigned now, bit quiet);
    int unsigned pick;
    fill_now = '0;
    for (int i = 0; i < fill_cycle.size() && !placed_fill.exists(now + 1); i++) begin
      if (fill_cycle[i] <= now + 1) begin
        fill_now.valid = 1'b1;
        fill_now.line = fill_line[i];
        fill_cycle.delete(i);
        fill_line.delete(i);
        break;
      end
    end
    if (placed_fill.exists(now + 1)) begin
      fill_now.valid = 1'b1;
      fill_now.line = placed_fill[now + 1];
    end
    if (placed_inval.exists(now + 1)) begin
      inval_next = 1'b1;
      inval_next_line = placed_inval[now + 1];
    end
    external_next = 1'b0;
    if (!inval_next && !quiet && chance_permille(external_permille)) begin
      external_next = 1'b1;
      external_size = size_e'(rand_below(4));
      external_addr = pick_addr(external_size, 70);
      external_data = xlen_t'(rand64());
      inval_next = 1'b1;
      inval_next_line = external_addr[PaddrW-1:LineOffsetW];
    end
    if (!inval_next && !quiet && chance_permille(evict_permille)) begin
      inval_next = 1'b1;
      pick = rand_below(3);
      inval_next_line = pick == 0 ? hot_base[PaddrW-1:LineOffsetW] : pick == 1 ?
          line_addr_t'(hot_base[PaddrW-1:LineOffsetW] + 1) :
          line_addr_t'(spread_base[PaddrW-1:LineOffsetW] + rand_below(spread_lines));
    end
    inval_now = '0;
    if (inval_next) begin
      inval_now.valid = 1'b1;
      inval_now.line = inval_next_line;
    end
    inval_next = 1'b0;
  endfunction

  // Take the fill and invalidation presented this cycle into line presence
  function void take_line_events();
    if (fill_now.valid) begin
      present[fill_now.line] = 1'b1;
      fills++;
    end
    if (inval_now.valid) begin
      present[inval_now.line] = 1'b0;
      invals++;
    end
  endfunction

  // Perform the external write of this cycle after the reads of the cycle
  function void external_write();
    byte_mask_t mask;
    mask = lane_mask(external_addr, external_size);
    void'(write_word(external_addr[PaddrW-1:WordOffsetW], mask, external_data << (8 * external_addr[2:0])));
    external_writes++;
  endfunction

  // Set memory bytes outside the order of the run, between litmus iterations
  function void poke(paddr_t addr, size_e size, xlen_t value);
    void'(write_word(addr[PaddrW-1:WordOffsetW], lane_mask(addr, size), value << (8 * addr[2:0])));
  endfunction

  function string report();
    return $sformatf({"reads %0d (hit %0d miss %0d busy %0d conflict %0d error %0d), ",
                      "writes %0d (done %0d miss %0d busy %0d conflict %0d error %0d), ",
                      "fills %0d, invalidations %0d, external writes %0d"},
                     reads, read_hits, read_misses, read_busy, read_conflicts, read_errors, writes,
                     write_done, write_misses, write_busy, write_conflicts, write_errors, fills, invals,
                     external_writes);
  endfunction
endclass
