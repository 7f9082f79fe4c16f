`verilator_config

// Compiled once for both benches. Inlined, the top would be copied into each
// bench and the model would be as large as the two models of its own.
no_inline -module "lgn_gnss_compact_top"
