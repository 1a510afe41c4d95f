`verilator_config

// Each unit uses a subset of the shared package; unused package parameters
// and unused fields of package helper arguments are expected.
lint_off -rule UNUSEDPARAM -file "*/chv_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/chv_pkg.sv"

// The FPU pipes leave open the result-register outputs that they do not need
lint_off -rule PINCONNECTEMPTY -file "*/chv_fpu_cmp.sv"
lint_off -rule PINCONNECTEMPTY -file "*/chv_fpu_cvt.sv"
lint_off -rule PINCONNECTEMPTY -file "*/chv_fma16.sv"
