`verilator_config
// Power manager waivers
// The clock gate cell model is a latch by design, like the wrapper's own model
lint_off -rule LATCH -file "*rtl/common/macros/ICGx1_ASAP7_75t_R.v"
