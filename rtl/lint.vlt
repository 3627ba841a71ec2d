`verilator_config
// Simulation-only assertion enables start from a declared zero, because the
// random power-up state can clock an assertion before the first reset
lint_off -rule PROCASSINIT
