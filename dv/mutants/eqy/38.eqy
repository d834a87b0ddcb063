# =============================================================================
# 38.eqy : impulse-response read-back set up in every transform clock
# =============================================================================

# The copy loads the read-back scale and clears the tap counter on every
# clock of the transform state, where the product file does so only on the
# done strobe. Both sides load the same values on that strobe, and the state
# moves to the read-back on it.
#
# Both sides see the memory through the same proof model
# (dv/mutants/eqy/cdm_fft_ir_done.sv). It passes the done strobe only while
# o_transform is high, because cdm_fft drives i_done with the engine's done
# gated by o_transform. The engine belongs to the memory only during the
# inverse transform, and the read-back starts when that transform ends (FFT
# datasheet, sections 6.3 and 6.5), so the proof covers every trace that the
# unit presents. The model also presents o_ir as zero while o_ir_valid is
# low, because a tap is taken only with its strobe (FFT datasheet, section
# 2). The banks are read through dv/mutants/eqy/cdm_ram_sp_gated.sv, which
# passes the address on only while the bank is enabled and the data only
# with a write, and leaves the array to an opaque core. A disabled
# cdm_ram_sp ignores both, so the bank ports are compared where they act.
#
# Both sides start from the same state with every register zero, which is
# the reset state of the control. The scale, the tap counter and the tap
# pipeline behind it differ between the sides during the transform and are
# taken out of the matching. The state, the valid flags of the read-back,
# the bank enables and addresses, the done gate and the masked tap share one
# partition, which the property-directed solver proves from the start state.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/fft/cdm_fft_pkg.sv dv/mutants/eqy/cdm_ram_sp_core.sv dv/mutants/eqy/cdm_ram_sp_gated.sv rtl/fft/cdm_fft_ir.sv dv/mutants/eqy/cdm_fft_ir_done.sv --top cdm_fft_ir_done
blackbox cdm_ram_sp_core*
prep -top cdm_fft_ir_done
flatten
opt_clean
setundef -init -zero

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/fft/cdm_fft_pkg.sv dv/mutants/eqy/cdm_ram_sp_core.sv dv/mutants/eqy/cdm_ram_sp_gated.sv MUTANT_COPY dv/mutants/eqy/cdm_fft_ir_done.sv --top cdm_fft_ir_done
blackbox cdm_ram_sp_core*
prep -top cdm_fft_ir_done
flatten
opt_clean
setundef -init -zero

[match cdm_fft_ir_done]
gold-nomatch u_ir.tap_r
gate-nomatch u_ir.tap_r
gold-nomatch u_ir.issued_all_r
gate-nomatch u_ir.issued_all_r
gold-nomatch u_ir.right_r
gate-nomatch u_ir.right_r
gold-nomatch u_ir.right_shift_r
gate-nomatch u_ir.right_shift_r
gold-nomatch u_ir.left_shift_r
gate-nomatch u_ir.left_shift_r
gold-nomatch u_ir.round_r
gate-nomatch u_ir.round_r
gold-nomatch u_ir.tap_pos
gate-nomatch u_ir.tap_pos
gold-nomatch u_ir.read_first_r
gate-nomatch u_ir.read_first_r
gold-nomatch u_ir.read_last_r
gate-nomatch u_ir.read_last_r
gold-nomatch u_ir.read_tap_r
gate-nomatch u_ir.read_tap_r
gold-nomatch u_ir.read_bank_r
gate-nomatch u_ir.read_bank_r
gold-nomatch u_ir.read_addr_r
gate-nomatch u_ir.read_addr_r
gold-nomatch u_ir.zero_first_r
gate-nomatch u_ir.zero_first_r
gold-nomatch u_ir.zero_last_r
gate-nomatch u_ir.zero_last_r
gold-nomatch u_ir.zero_tap_r
gate-nomatch u_ir.zero_tap_r
gold-nomatch u_ir.zero_bank_r
gate-nomatch u_ir.zero_bank_r
gold-nomatch u_ir.zero_addr_r
gate-nomatch u_ir.zero_addr_r
gold-nomatch u_ir.read_done
gate-nomatch u_ir.read_done
gold-nomatch u_ir.stored
gate-nomatch u_ir.stored
gold-nomatch u_ir.wide_re_r
gate-nomatch u_ir.wide_re_r
gold-nomatch u_ir.wide_im_r
gate-nomatch u_ir.wide_im_r
gold-nomatch u_ir.scale_first_r
gate-nomatch u_ir.scale_first_r
gold-nomatch u_ir.scale_last_r
gate-nomatch u_ir.scale_last_r
gold-nomatch u_ir.scale_tap_r
gate-nomatch u_ir.scale_tap_r
gold-nomatch u_ir.ir_r
gate-nomatch u_ir.ir_r
gold-nomatch u_ir.o_ir
gate-nomatch u_ir.o_ir
gold-nomatch ir
gate-nomatch ir
gold-nomatch u_ir.g_bank*.ram_addr
gate-nomatch u_ir.g_bank*.ram_addr
gold-nomatch u_ir.g_bank*.u_bank.i_addr
gate-nomatch u_ir.g_bank*.u_bank.i_addr

[collect cdm_fft_ir_done]
group done,u_ir.i_done,o_transform,u_ir.o_transform,u_ir.state_r,u_ir.state_nxt,u_ir.g_bank*.ram_en,u_ir.g_bank*.u_bank.i_en,u_ir.issue_phase_r,u_ir.read_valid_r,u_ir.zero_valid_r,u_ir.scale_valid_r,u_ir.ir_valid_r,o_ir,o_ir_valid,u_ir.o_ir_valid,u_ir.g_bank*.u_bank.addr

# Most partitions are small and go to the built-in solver
[strategy sat]
use sat
depth 2
timeout 60

# The shared partition takes about eight minutes
[strategy pdr]
use sby
engine abc pdr
timeout 1500
