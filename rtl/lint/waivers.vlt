// Lint waivers, each with its reason above it
`verilator_config
