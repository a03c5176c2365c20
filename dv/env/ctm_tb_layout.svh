// Chain layouts of the top-level testbenches

localparam int unsigned NumEp = NUM_BRANCHES * HOPS;

// Tiles of 4 chains on the first hops and cores of 2 chains on the last. The mixed layout has
// four broadcast tiles, two single tiles and two cores (ids 6 and 7) on two branches of 4 hops.
function automatic logic [135:0][4:0] chain_counts();
  if (MIXED) begin
    chain_counts = '{default: 5'd1};
    for (int e = 0; e < 4; e++) chain_counts[e] = 5'd4;
    chain_counts[4] = 5'd3;
    chain_counts[5] = 5'd2;
    chain_counts[6] = 5'd4;
    chain_counts[7] = 5'd1;
  end else begin
    chain_counts = banded_chains('{NumEp - NUM_BRANCHES, MaxEp, MaxEp}, '{4, 2, 2});
  end
endfunction

function automatic logic [135:0][11:0] chain_lengths();
  if (MIXED) begin
    chain_lengths = '{default: 12'd1};
    for (int e = 0; e < 4; e++) chain_lengths[e] = 12'd7;
    chain_lengths[4] = 12'd8;
    chain_lengths[5] = 12'd1;
    chain_lengths[6] = 12'd2;
    chain_lengths[7] = 12'd3;
  end else begin
    chain_lengths = banded_lengths('{NumEp - NUM_BRANCHES, MaxEp, MaxEp},
                                   '{TILE_LENGTH, CORE_LENGTH, CORE_LENGTH});
  end
endfunction

localparam logic [135:0][4:0] Chains = chain_counts();
localparam logic [135:0][11:0] Lengths = chain_lengths();

// Cores at 600 MHz on the last hop, tiles at 200 MHz
function automatic ctm_env_pkg::ctm_env_cfg new_cfg();
  new_cfg = new(NAME, NUM_BRANCHES, HOPS);
  new_cfg.wrappers = WRAPPERS;
  if (WATCHDOG != 0) new_cfg.watchdog_cycles = WATCHDOG;
  new_cfg.set_layout(Chains, Lengths);
  for (int e = 0; e < NumEp; e++) begin
    new_cfg.core_period_ns[e] = e >= NumEp - NUM_BRANCHES ? 1.667 : 5.0;
  end
endfunction
