`verilator_config
// Lint waivers for Verilator -Wall. Each waiver names the file and the
// warning and says why the construct is intended.
