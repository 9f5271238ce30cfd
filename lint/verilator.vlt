`verilator_config
// Lint waivers of the design, each with its reason. Waivers of a single line stay next to
// that line in the source as a lint_off comment with the reason.
