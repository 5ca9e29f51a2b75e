`verilator_config
// Lint waivers of the shipped RTL, each with its reason

// Ports and fields named queue keep the specification's word. Verilator warns
// only because the word is common in C++, and renames it in its own model.
lint_off -rule SYMRSVDWORD -file "*rtl/*.sv" -match "*: 'queue'"
