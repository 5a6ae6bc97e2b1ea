`verilator_config

// the simulation model of the clock gate is a latch by design, synthesis maps it to ICGx1_ASAP7_75t_R
lint_off -rule LATCH -file "*rtl/pzl_clock_gate.v"

// the last tile column is wider than the word, and its spare read bits have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/pzl_ram_1r1w.v" -match "*bank_rd_data*"

// the tile models keep the parameter list of the ASAP7 platform models, including the unused X-corruption switch
lint_off -rule UNUSEDPARAM -file "*dv/tech/fakeregfile_*.v" -match "*corrupt_mem_on_X_p*"

// every module includes the shared localparam files and uses only part of them
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'PZL_*"

// pzl_ctx exports the ring-ratio shadow, but the demapper takes the derived constants on ctx_shadow_apsk instead
lint_off -rule UNUSEDSIGNAL -file "*rtl/pzl_demod.v" -match "*ctx_shadow_ring*"

// the full pending vector is read back over APB inside pzl_ctx, and the units only see the mark-pending vector
lint_off -rule UNUSEDSIGNAL -file "*rtl/pzl_demod.v" -match "*'ctx_pending'*"

// the priority encoders hold the bit position in an integer and keep only its low bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/pzl_demap_est.v" -match "*'bit_count'*"

// the early slot of the next token is used only by units that read per-carrier arrays one cycle ahead
lint_off -rule UNUSEDSIGNAL -file "*rtl/pzl_demap.v" -match "*cpr_pre_*"
