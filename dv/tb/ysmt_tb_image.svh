// Program images of the testbench models

// Included in the body of every model that holds a copy of the program memory,
// after its memory and active declarations. It has no include guard because
// each model needs its own copy.

localparam xlen_t MemoryBase = 64'h8000_0000;
localparam int unsigned RegionBytes = RegionWords * 8;

function automatic logic [63:0] next_random(logic [63:0] state);
  logic [63:0] value;
  value = state;
  value ^= value << 13;
  value ^= value >> 7;
  value ^= value << 17;
  return value;
endfunction

function automatic xlen_t region_base(int unsigned thread);
  return MemoryBase + xlen_t'(thread) * xlen_t'(RegionBytes);
endfunction

// Load each thread's image into its region, zero where no program is given
task automatic load_images();
  logic [63:0] image[RegionWords];
  string stem;
  for (int unsigned thread = 0; thread < NumThreads; thread++) begin
    for (int unsigned word = 0; word < RegionWords; word++) begin
      image[word] = '0;
    end
    active[thread] = $value$plusargs($sformatf("program%0d=%%s", thread), stem);
    if (active[thread]) begin
      $readmemh({stem, ".hex"}, image);
    end
    for (int unsigned word = 0; word < RegionWords; word++) begin
      memory[thread*RegionWords+word] = image[word];
    end
  end
endtask
