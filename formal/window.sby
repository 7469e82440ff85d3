# ============================================================================
# window.sby : checker reset window opens after the first reset
# ============================================================================

# The proof and cover tasks assume a reset in the first cycle, as the other
# harnesses do. The control task drops it, so the guard stays shut and the
# proof must fail. The quiet task never resets, so no cover may be reached.

[tasks]
proof
cover
control
quiet

[options]
proof: mode prove
cover: mode cover
control: mode prove
quiet: mode cover
control: expect fail
quiet: expect fail
depth 8

[engines]
smtbmc yices

[script]
proof: read_slang --top mnd_fv_window mnd_chk_reset_window.sv mnd_fv_window.sv
cover: read_slang --top mnd_fv_window mnd_chk_reset_window.sv mnd_fv_window.sv
control: read_slang --top mnd_fv_window -G START_RESET=0 mnd_chk_reset_window.sv mnd_fv_window.sv
quiet: read_slang --top mnd_fv_window -G START_RESET=0 -G ANY_RESET=0 mnd_chk_reset_window.sv mnd_fv_window.sv
prep -top mnd_fv_window

[files]
rtl/chk/mnd_chk_reset_window.sv
formal/mnd_fv_window.sv
