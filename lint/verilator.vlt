// Lint waivers, each with its reason in the comment above it

`verilator_config

// Shared constants and types of the package serve every unit, and any one build uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// Checkers read the asynchronous reset as a level in disable iff, which is no flop
lint_off -rule SYNCASYNCNET -file "*" -match "Signal flopped as both synchronous and async: 'rst_*"

// The checker of jr_cfg reads the clear of its matrix-facing registers the same way
lint_off -rule SYNCASYNCNET -file "*rtl/jr_top.sv" -match "Signal flopped as both synchronous and async: 'jr_top.rst_cfg_bx_n'"

// A synchronized reset is also passed as data to the other clock domain, which must see its reset state
lint_off -rule SYNCASYNCNET -file "*rtl/lib/jr_reset_sync.sv"
