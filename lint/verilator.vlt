`verilator_config

// Shared parameters
// Every module includes the whole parameter file and uses only part of it.
// The match on the message is needed because an inline lint_on after an
// include in another file overrides a plain file waiver.
lint_off -rule UNUSEDPARAM -file "*rtl/include/hc_params.vh" -match "Parameter is not used: 'HC_*"
lint_off -rule UNUSEDPARAM -file "*rtl/include/hc_itp_params.vh" -match "Parameter is not used: 'HC_*"

// APB4 protection
// PPROT is ignored, every access is treated alike.
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/hc_regs.v" -match "*apb_pprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/hc_itp_regs.v" -match "*apb_pprot*"

// Macro column padding
// The last 64-bit macro column is only partly used when the width is not a multiple of 64.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hc_ram_1r1w.v" -match "*rd_data_pad*"

// Bimodal row hash at the layout size
// Fewer rows take fewer PC bits from each half of the hash. The message names
// the bits of BIM_ROW_W 7, so any other size still warns.
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/hc_tage.v" -match "Bits of signal are not used: 'grant_pc_s0'[26:25,15:14]"
