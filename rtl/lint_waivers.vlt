`verilator_config
// Each waiver names the file and the reason.
// At layout size the dictionary word index is 9 bits, so the loader's upper address bits are ignored
lint_off -rule UNUSEDSIGNAL -file "*tjw_ctrl_loader.v" -match "*beat_addr_reg*"
// Units whose stages run from the skid buffer's gated ready leave its ungated copy empty
lint_off -rule PINCONNECTEMPTY -file "*.v" -match "*'s_ready_ungated'*"
