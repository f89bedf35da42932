`verilator_config
// abort is the specification's name for the command; the warning only concerns Verilator's own generated C++
lint_off -rule SYMRSVDWORD -file "*/cuwb_pkg.sv" -match "*abort*"
