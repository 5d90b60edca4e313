`verilator_config
// One configuration package per build, each named shn_cfg_pkg, so the
// package name cannot match every file name.
lint_off -rule DECLFILENAME -file "*/shn_cfg_pkg_*.sv"
