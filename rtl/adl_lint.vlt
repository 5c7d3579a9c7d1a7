`verilator_config

// the package holds the constants of every unit and of the testbench, and each build reads only some
lint_off -rule UNUSEDPARAM -file "*/adl_pkg.sv"

// the address helpers take a whole address and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*/adl_pkg.sv" -match "Bits of function variable are not used: '*'*"

// the hash table is read only by the signature, which the base build leaves out
lint_off -rule UNUSEDPARAM -file "*/adl_sig_h3_pkg.sv"

// the synchronizer's last stage is the asynchronous clear of the block, which is its purpose
lint_off -rule SYNCASYNCNET -file "*/adl_reset_sync.sv"
