`verilator_config

// The shared packages hold the widths and constants of every unit and of both
// builds, so a build or a unit lint leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/lgn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lgn_host_pkg.sv"

// Flops are reset asynchronously by rst_ni (rst_n inside the core), and the
// disable condition of the assertion macros samples the same net, which the
// linter counts as a synchronous use.
lint_off -rule SYNCASYNCNET

// The AXI4-Lite protection bits carry no meaning for this block. Every access is
// taken alike, which the AXI4-Lite protocol allows for a slave.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lgn_regs_axil.sv" -match "*s_axil_awprot_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lgn_regs_axil.sv" -match "*s_axil_arprot_i*"

// The aiding unit is not built yet. Its stream port is refused with tready low,
// so the records on it are never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lgn_core.sv" -match "*s_axis_aid_t*"

// Dumps carry their channel's record enable for the dump arbiter. Tracking has
// no use for it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lgn_epoch_sum.sv" -match "*'dump_i'*"

// The core has the register, record and aiding ports of both builds. Each top
// leaves the outputs of the other build's ports open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/lgn_gnss_top.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/lgn_gnss_compact_top.sv"

// The APB protection bits carry no meaning for this block, as on AXI4-Lite.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lgn_regs_apb.sv" -match "*s_apb_pprot_i*"
