// Coverage waivers
//
// Each waiver carries its reason in the comment above it. Every coverage build
// reads this file, and nothing else removes code from the coverage figures.

`verilator_config

// The RAM macros are simulation models of PDK macros. Synthesis keeps them as
// black boxes, so they are not part of the design that is measured.
coverage_off -file "*rtl/sim/*"
