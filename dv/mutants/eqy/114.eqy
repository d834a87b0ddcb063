# =============================================================================
# 114.eqy : Doppler gain factors with the lag strobe reset to 1
# =============================================================================

# Both sides start from their own state after reset, the copy with the lag
# strobe set. This holds because the unit is used only after a reset, and
# every later reset or flush is an input of the proof. The pilot RAM and the
# reciprocal are the same on both sides, so their outputs are shared inputs.
# The stray strobe multiplies the pass factors as reset left them, which
# writes the lag factors with their own reset values. The pass factors, the
# strobes and the lag products are taken out of matching and are compared
# through what reads them. Each pass factor is also compared as a new output
# (the names ending in _seen), and these outputs, the step product and the
# lag factors form one partition. A new output only adds a comparison, so
# the proof covers every original output.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/trk/cdm_trk_pkg.sv rtl/trk/cdm_trk_dop_pkg.sv rtl/common/cdm_ram_1r1w.sv rtl/common/cdm_recip_pkg.sv rtl/common/cdm_recip.sv rtl/trk/cdm_trk_dop.sv --top cdm_trk_dop
blackbox cdm_ram_1r1w* cdm_recip*
prep -top cdm_trk_dop
cd cdm_trk_dop
add -output mant0_seen 15
add -output mant1_seen 15
add -output mant2_seen 15
add -output exp0_seen 8
add -output exp1_seen 8
add -output exp2_seen 8
connect -set mant0_seen mant0_r
connect -set mant1_seen mant1_r
connect -set mant2_seen mant2_r
connect -set exp0_seen exp0_r
connect -set exp1_seen exp1_r
connect -set exp2_seen exp2_r
cd ..
setattr -set init 1'd0 w:lag_go_r
setattr -set init 1'd0 w:lag_norm_go_r
setattr -set init 30'd0 w:lag1_factor_product_r
setattr -set init 30'd0 w:lag2_factor_product_r
setattr -set init 9'd0 w:lag1_exp_sum_r
setattr -set init 9'd0 w:lag2_exp_sum_r
setattr -set init 15'd16384 w:mant0_r
setattr -set init 15'd16384 w:mant1_r
setattr -set init 15'd16384 w:mant2_r
setattr -set init 8'd0 w:exp0_r
setattr -set init 8'd0 w:exp1_r
setattr -set init 8'd0 w:exp2_r
setattr -set init 15'd16384 w:lag1_mant_r
setattr -set init 15'd16384 w:lag2_mant_r
setattr -set init 10'd0 w:lag1_exp_r
setattr -set init 10'd0 w:lag2_exp_r
setundef -init -zero

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/trk/cdm_trk_pkg.sv rtl/trk/cdm_trk_dop_pkg.sv rtl/common/cdm_ram_1r1w.sv rtl/common/cdm_recip_pkg.sv rtl/common/cdm_recip.sv MUTANT_COPY --top cdm_trk_dop
blackbox cdm_ram_1r1w* cdm_recip*
prep -top cdm_trk_dop
cd cdm_trk_dop
add -output mant0_seen 15
add -output mant1_seen 15
add -output mant2_seen 15
add -output exp0_seen 8
add -output exp1_seen 8
add -output exp2_seen 8
connect -set mant0_seen mant0_r
connect -set mant1_seen mant1_r
connect -set mant2_seen mant2_r
connect -set exp0_seen exp0_r
connect -set exp1_seen exp1_r
connect -set exp2_seen exp2_r
cd ..
setattr -set init 1'd1 w:lag_go_r
setattr -set init 1'd0 w:lag_norm_go_r
setattr -set init 30'd0 w:lag1_factor_product_r
setattr -set init 30'd0 w:lag2_factor_product_r
setattr -set init 9'd0 w:lag1_exp_sum_r
setattr -set init 9'd0 w:lag2_exp_sum_r
setattr -set init 15'd16384 w:mant0_r
setattr -set init 15'd16384 w:mant1_r
setattr -set init 15'd16384 w:mant2_r
setattr -set init 8'd0 w:exp0_r
setattr -set init 8'd0 w:exp1_r
setattr -set init 8'd0 w:exp2_r
setattr -set init 15'd16384 w:lag1_mant_r
setattr -set init 15'd16384 w:lag2_mant_r
setattr -set init 10'd0 w:lag1_exp_r
setattr -set init 10'd0 w:lag2_exp_r
setundef -init -zero

[match cdm_trk_dop]
gold-nomatch lag_go_r
gate-nomatch lag_go_r
gold-nomatch lag_norm_go_r
gate-nomatch lag_norm_go_r
gold-nomatch lag1_factor_product_r
gate-nomatch lag1_factor_product_r
gold-nomatch lag2_factor_product_r
gate-nomatch lag2_factor_product_r
gold-nomatch lag1_exp_sum_r
gate-nomatch lag1_exp_sum_r
gold-nomatch lag2_exp_sum_r
gate-nomatch lag2_exp_sum_r
gold-nomatch mant0_r
gate-nomatch mant0_r
gold-nomatch mant1_r
gate-nomatch mant1_r
gold-nomatch mant2_r
gate-nomatch mant2_r
gold-nomatch exp0_r
gate-nomatch exp0_r
gold-nomatch exp1_r
gate-nomatch exp1_r
gold-nomatch exp2_r
gate-nomatch exp2_r
gold-nomatch step_exp
gate-nomatch step_exp

[collect cdm_trk_dop]
group mant0_seen,mant1_seen,mant2_seen,exp0_seen,exp1_seen,exp2_seen,step_product_r,lag1_mant_r,lag2_mant_r,lag1_exp_r,lag2_exp_r

# Most partitions are small and go to the built-in solver, which needs no
# process start for each.
[strategy sat]
use sat
depth 2
timeout 60

# Signal correspondence over four clocks finds the pass factors of both sides
# equal, after which both lag products are one term. It only merges signals
# that it proves equal from the initial state, so the property check that
# follows holds for the unreduced partition.
[strategy scorr]
use sby
engine abc scorr -F 4; pdr
timeout 300
