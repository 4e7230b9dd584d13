`verilator_config

// Every module includes the whole shared header, so most of its BOL_
// localparams are unused in any one module. A file pattern on the header
// only covers its first inclusion, so the waiver matches the name instead.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'BOL_*"
