// Lint waivers of the column testbench, each with its reason above it

`verilator_config

// Sample and BC counts are 64-bit, and they meet 32-bit package constants and narrow fields
lint_off -rule WIDTHEXPAND -file "*dv/unit/core_col/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/core_col/*"

// The stand-in file replaces the real region under its module name
lint_off -rule DECLFILENAME -file "*dv/unit/core_col/jr_pix_region_standin.sv"

// Test state in tasks and the main block is static on purpose
lint_off -rule IMPLICITSTATIC -file "*dv/unit/core_col/*"

// Testbench loop variables and helpers use part of their bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/core_col/*"

// The testbench drives the matrix reset and samples it as a level between clock edges
lint_off -rule SYNCASYNCNET -file "*dv/unit/core_col/*" -match "*rst_bx_n*"
