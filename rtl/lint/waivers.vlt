`verilator_config

// Each waiver names the file and gives its reason.

// The links leaving the mesh edge lead nowhere, so their bits are never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mar_mesh.v" -match "*'out_*"
