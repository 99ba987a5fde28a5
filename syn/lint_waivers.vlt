// Lint waivers
//
// Each waiver carries its reason in the comment above it.

`verilator_config

// The package holds the constants of every build, and a build that leaves out
// events, statistics or tiers leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ldn_pkg.sv"

// The event engine issues every burst with ID 0, so the returned ID carries no
// information and is not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ldn_axi_wr_if.sv" -match "*'bid'*"
