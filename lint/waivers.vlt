`verilator_config

// the request vector of the RAM wrapper is read only by its bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/npl_ram_sp.v" -match "*'req'*"
