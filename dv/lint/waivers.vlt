`verilator_config
// The coefficient banks are latch arrays by design; they are the only intended latches
lint_off -rule LATCH -file "*/rtl/alp_coef_bank.v"
// The behavioural clock gate holds its enable in a latch; synthesis uses the library gate cell
lint_off -rule LATCH -file "*/rtl/alp_clock_gate.v"
