# Structural checks on the elaborated design

set top $::env(ELAB_TOP)
set file_list $::env(ELAB_FILE_LIST)
set out $::env(ELAB_OUT)

# Load the macro and cell views as black boxes
foreach lib [split $::env(ELAB_LIBS)] {
  yosys read_liberty -lib $lib
}

yosys read_slang -D SYNTHESIS -I rtl/include -f $file_list --top $top
yosys hierarchy -check -top $top
yosys proc

# List latches while their source is still known
yosys tee -q -o $out/latches.txt dump t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*

yosys flatten
yosys tee -q -o $out/check.txt check
yosys tee -q -o $out/scc.txt scc
yosys tee -q -o $out/stat.txt stat
