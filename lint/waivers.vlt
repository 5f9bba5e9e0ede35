// =============================================================================
// waivers.vlt: lint waivers that cannot stand inline
// =============================================================================

`verilator_config

// The shared package holds sizes for every unit, and each unit uses a part
lint_off -rule UNUSEDPARAM -file "*sl_pkg.sv"

// The disable condition of every concurrent assertion reads the asynchronous
// reset, which this check takes for a synchronous use
lint_off -rule SYNCASYNCNET

// The generator's allocate bit and the other sources' bits share one vector,
// which the simulator's ordering sees as a loop. The structural check of
// synthesis finds no combinational loop there.
lint_off -rule UNOPTFLAT -file "*sl_estop*.sv" -match "*alloc*"
