`verilator_config

// the request vector of the RAM wrapper is read only by its bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/npl_ram_sp.v" -match "*'req'*"

// The shared include files declare more constants than any one module uses. Their
// names all start with NPL_, so they are matched by name, because a waiver by file does
// not reach the copies that the linter makes of modules with parameters.
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'NPL_*"

// the host interface ignores the two byte-address bits of every word access
lint_off -rule UNUSEDSIGNAL -file "*rtl/hif/npl_hif.v" -match "*'paddr'[1:0]*"
