`verilator_config
// Waivers for `verilator --lint-only -Wall`, each with its reason.

// The shared packages define the complete ISA encodings, causes, CSR addresses and both
// configurations for every unit; a given unit or configuration reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/wh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/wh_cfg_pkg.sv"

// `interrupt` is the field name of the RISC-V Efficient Trace ingress port; it is not used as
// a C++ identifier by any bench code.
lint_off -rule SYMRSVDWORD -file "*rtl/interfaces/wh_trace_if.sv" -match "*interrupt*"

// Range checks written for any memory map or fetch window; with the shipped parameters
// (DeviceBase = 0, a window that starts at parcel 0) one bound is constant.
lint_off -rule UNSIGNED -file "*rtl/mmu/wh_mmu_pkg.sv" -match "*Comparison is constant*"
lint_off -rule UNSIGNED -file "*rtl/fetch/wh_fetch_align.sv" -match "*Comparison is constant*"

// The debug unit's package defines the complete DTM, debug-module register and debug-memory
// maps of the specification as named constants; the modules read only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/debug/wh_dbg_pkg.sv"
