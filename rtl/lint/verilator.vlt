`verilator_config

// Waivers, each with its reason

// Package parameters serve every unit, so one build need not use each of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
