`verilator_config

// Shared include files declare every name for every module that includes them.
// The -match form is needed because a plain -file waiver covers only the first
// inclusion of a file.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/trn_common.vh" -match "*"

// The behavioural clock gate holds its enable in a latch on purpose
lint_off -rule LATCH -file "*rtl/common/trn_clk_gate.v"

// Macro views generated from the Liberty files have ports and no body
lint_off -file "*/lint/trn_macro_stubs.v"
