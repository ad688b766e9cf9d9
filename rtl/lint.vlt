`verilator_config

// The macro models take the PDK's pin names, which do not follow the house prefixes
lint_off -rule DECLFILENAME -file "*/rtl/ram/models/*"

// A channel number is three bits in every build, so at two channels its upper bits are not read
lint_off -rule UNUSEDSIGNAL -file "*/rtl/agc/dh_agc.sv" -match "Bits of signal are not used: 'retired_chan'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/out/dh_out.sv" -match "Bits of signal are not used: 'i_rd_chan'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mf/dh_mf.sv" -match "Bits of signal are not used: 'slot_chan_r'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/ctx/dh_ctx.sv" -match "Bits of function variable are not used: 'chan'*"
