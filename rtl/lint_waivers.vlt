`verilator_config
// Lint waivers of the shipped RTL, each with its reason

// Ports and fields named queue keep the specification's word. Verilator warns
// only because the word is common in C++, and renames it in its own model.
lint_off -rule SYMRSVDWORD -file "*rtl/*.sv" -match "*: 'queue'"

// Interface fields that only the bound checkers, the formal harness and the
// unit testbenches read. The shipped build leaves those out, so Verilator sees
// no reader, but the fields stay so the checkers can observe each event.
lint_off -rule UNUSEDSIGNAL -file "*rtl/utm_adm_if.sv" -match "*'req_length'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/utm_qstate_if.sv" -match "*'unlink_cells'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/utm_qstate_if.sv" -match "*'head'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/utm_qstate_if.sv" -match "*'pkt_count'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/utm_qstate_if.sv" -match "*'writing_valid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/utm_unlink_if.sv" -match "*'victim_length'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/utm_class_if.sv" -match "*'in_flight'"
