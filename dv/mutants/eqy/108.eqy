# =============================================================================
# 108.eqy : reading check with the difference stage's last flag reset to 1
# =============================================================================

# The copy ends a pass five clocks after every reset, clear or restart, and
# that pass end clears the gather, the profile count, the sum of rule moves
# and the busy flag. A restart is either the restart input or a rule move
# that the gather rules turn into one. Both sides start from their own state
# after reset, the copy with the flag set, and the history of the model
# records that reset.
#
# Both sides see the check through the same proof model
# (dv/mutants/eqy/cdm_trk_read_gap.sv). It drops a tap in the six clocks
# after a reset, clear, restart or rule move. It drops a rule move on the
# clock of a tap or in the three clocks after one, and a restart on the clock
# of a tap or in the five clocks after one. It also drops a restart or a rule
# move in the six clocks after a reset, clear, restart or rule move, and a
# restart on the clock of a rule move. The tracking unit presents none of
# these, so the proof covers every trace the unit can give.
#
# A reset or clear empties the tap pipeline of the profile scan, and the
# first tap after it reaches the check eight clocks later at the earliest. It
# also clears the anchor, and a rule move needs a held anchor, which only a
# profile decision sets. A rule move is decided four clocks after the last
# tap of a profile, once a profile. A restart is a move of the check at the
# end of a candidate pass, which starts six clocks after the last tap of a
# profile and lasts more than 70 clocks, during which no tap arrives. The
# next tap and the next rule move follow from the next profile, whose first
# tap comes more than 18,000 clocks after the last (tracking datasheet,
# sections 6.3, 6.6 and 6.7).
#
# With these rules the gather and the sum of rule moves are empty whenever
# the stray pass end arrives, and no candidate pass has started since the
# restart. The induction sees this only if the gather registers, the profile
# end delay, the move strobes and sum, the valid flags of the candidate pass
# and the outputs share one partition, so they are grouped. The last flags
# and the terms they drive differ between the sides for five clocks and are
# taken out of the matching, as are the model and the aliases and
# combinational terms of the grouped registers. The candidate datapath keeps
# its own partitions and is compared at its registers, which keeps the
# multipliers out of the induction.
[gold]
read_slang -D SYNTHESIS rtl/cdm_pkg.sv rtl/trk/cdm_trk_read.sv dv/mutants/eqy/cdm_trk_read_gap.sv --top cdm_trk_read_gap
hierarchy -top cdm_trk_read_gap
prep -top cdm_trk_read_gap
memory_map
opt_clean
setattr -set init 1'd0 w:u_read.diff_last_r
setattr -set init 6'b000001 w:event_seen_r
setundef -init -zero

[gate]
read_slang -D SYNTHESIS rtl/cdm_pkg.sv MUTANT_COPY dv/mutants/eqy/cdm_trk_read_gap.sv --top cdm_trk_read_gap
hierarchy -top cdm_trk_read_gap
prep -top cdm_trk_read_gap
memory_map
opt_clean
setattr -set init 1'd1 w:u_read.diff_last_r
setattr -set init 6'b000001 w:event_seen_r
setundef -init -zero

[match cdm_trk_read_gap]
gold-nomatch tap_valid
gate-nomatch tap_valid
gold-nomatch restart
gate-nomatch restart
gold-nomatch move
gate-nomatch move
gold-nomatch event_seen_r
gate-nomatch event_seen_r
gold-nomatch tap_seen_r
gate-nomatch tap_seen_r
gold-nomatch u_read.i_tap_valid
gate-nomatch u_read.i_tap_valid
gold-nomatch u_read.i_restart
gate-nomatch u_read.i_restart
gold-nomatch u_read.i_move
gate-nomatch u_read.i_move
gold-nomatch u_read.restart
gate-nomatch u_read.restart
gold-nomatch u_read.far_move
gate-nomatch u_read.far_move
gold-nomatch u_read.profile_close
gate-nomatch u_read.profile_close
gold-nomatch u_read.start_jump
gate-nomatch u_read.start_jump
gold-nomatch u_read.overrun
gate-nomatch u_read.overrun
gold-nomatch u_read.diff_last_r
gate-nomatch u_read.diff_last_r
gold-nomatch u_read.fold_last_r
gate-nomatch u_read.fold_last_r
gold-nomatch u_read.wrap_last_r
gate-nomatch u_read.wrap_last_r
gold-nomatch u_read.dist_last_r
gate-nomatch u_read.dist_last_r
gold-nomatch u_read.pass_end_r
gate-nomatch u_read.pass_end_r
gold-nomatch u_read.eval_done
gate-nomatch u_read.eval_done
gold-nomatch u_read.gather_clear
gate-nomatch u_read.gather_clear
gold-nomatch u_read.eval_start
gate-nomatch u_read.eval_start
gold-nomatch u_read.wins
gate-nomatch u_read.wins
gold-nomatch u_read.run_start
gate-nomatch u_read.run_start
gold-nomatch u_read.run_close
gate-nomatch u_read.run_close
gold-nomatch u_read.moment_r
gate-nomatch u_read.moment_r
gold-nomatch u_read.low_sum
gate-nomatch u_read.low_sum

[collect cdm_trk_read_gap]
group u_read.weigh_valid_r,u_read.weigh_last_r,u_read.bins_r*,u_read.total_r,u_read.sum_valid_r,u_read.sum_last_r,u_read.product_r,u_read.moment_low_r,u_read.carry_r,u_read.high_valid_r,u_read.high_last_r,u_read.moment_high_r,u_read.profile_end_r,u_read.close_delay_r,u_read.profiles_r,u_read.move_valid_r,u_read.move_sum_valid_r,u_read.moved_r,u_read.eval_busy_r,u_read.prep_r,u_read.pass_r,u_read.run_open_r,u_read.cand_valid_r,u_read.shift_valid_r,u_read.diff_valid_r,u_read.fold_valid_r,u_read.wrap_valid_r,u_read.dist_valid_r,u_read.best_found_r,o_move,o_reading*,u_read.o_move,u_read.o_reading*

[strategy sat]
use sat
depth 2
timeout 60

# The depth covers the five clocks in which the tap history of an arbitrary
# start state settles, the six of the event history and the five clocks of
# the stray flag.
[strategy induction]
use sby
depth 16
timeout 900
