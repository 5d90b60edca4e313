`verilator_config
// One configuration package per build, each named shn_cfg_pkg, so the
// package name cannot match every file name.
lint_off -rule DECLFILENAME -file "*/shn_cfg_pkg_*.sv"
// The build packages carry parameters for units that read them only in
// some builds.
lint_off -rule UNUSEDPARAM -file "*/shn_cfg_pkg_*.sv"
// Sharer-field and hash temporaries are wider than any one build uses, so
// that every branch elaborates in every build.
lint_off -rule UNUSEDSIGNAL -file "*/shn_pkg.sv"
// The synchronizer output is the asynchronous reset of the slice by design.
lint_off -rule SYNCASYNCNET -file "*/shn_rst_sync.sv"
// The flop limit of the register-file wrapper applies only to the ASAP7
// build, because only that build has macros.
lint_off -rule UNUSEDPARAM -file "*/shn_ram_1r1w.sv" -match "*MaxFlopBits*"
