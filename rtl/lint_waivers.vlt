`verilator_config
// ============================================================================
// lint_waivers.vlt : lint waivers for Verilator and slang
// ============================================================================
//
// Every waiver names one rule and one file, with its reason on the line
// above. Verilator reads this file as a configuration file, and the Makefile
// passes each "// slang: <option>" line to slang.
