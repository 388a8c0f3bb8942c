package vb_ram_init_pkg;

`ifdef VB_RAM_RANDOM_INIT
  // RAM contents come from a generator of their own, seeded from the run's
  // seed and the instance path. Drawing them with $urandom would shift every
  // later random choice of the testbench when a RAM is added or resized.
  localparam longint unsigned FNV_OFFSET = 64'hcbf29ce484222325;
  localparam longint unsigned FNV_PRIME = 64'h00000100000001b3;
  localparam longint unsigned GOLDEN_GAMMA = 64'h9e3779b97f4a7c15;

  function automatic longint unsigned init_seed(string path);
    longint unsigned hash;
    longint unsigned run_seed;
    if (!$value$plusargs("verilator+seed+%d", run_seed)) begin
      run_seed = 0;
    end
    hash = FNV_OFFSET;
    for (int i = 0; i < path.len(); i++) begin
      hash = (hash ^ longint'(path[i])) * FNV_PRIME;
    end
    return hash ^ (run_seed * GOLDEN_GAMMA);
  endfunction

  // splitmix64
  function automatic longint unsigned next_random(inout longint unsigned state);
    longint unsigned mixed;
    state = state + GOLDEN_GAMMA;
    mixed = (state ^ (state >> 30)) * 64'hbf58476d1ce4e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d049bb133111eb;
    return mixed ^ (mixed >> 31);
  endfunction
`endif

endpackage
