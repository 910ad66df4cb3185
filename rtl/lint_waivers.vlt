`verilator_config

// The SRAM macros are read as port-only modules made from their Liberty
// files, which drive nothing and carry the macro names.
lint_off -file "*/macros/macros.v"
