# First-path unit against its M007 mutant

# Read each register under one net with all its names. With the default alias
# buffers a name of the peak registers became a match point of its own and cut
# their hold path.
[options]
insbuf off

# Split the magnitude valid chain, so that only its last stage leaves the match
# points and the CORDIC data partitions keep the other stages as inputs
[gold]
read_slang -f gold.f --top trn_fpt_engine
prep -flatten -top trn_fpt_engine
splitnets w:u_sweep.u_mag.vec_valid

[gate]
read_slang -f gate.f --top trn_fpt_engine
prep -flatten -top trn_fpt_engine
splitnets w:u_sweep.u_mag.vec_valid

# Keep the peak clear, the magnitude valid and the peak quad valid inside the
# peak partitions, because the extra clear after reset meets a peak search that
# is already at its reset state
[match trn_fpt_engine]
gold-nomatch peak_clear_r
gold-nomatch u_sweep.peak_clear
gold-nomatch u_sweep.u_peak.peak_clear
gold-nomatch u_sweep.u_peak.quad_valid_s1
gold-nomatch u_sweep.u_peak.mag_valid
gold-nomatch u_sweep.mag_valid
gold-nomatch u_sweep.u_mag.mag_valid
gold-nomatch u_sweep.u_mag.vec_valid\[4\]

[collect trn_fpt_engine]
join *

# Try a short induction first, then one deep enough to flush the valid chain
[strategy short]
use sby
depth 2
engine smtbmc yices

[strategy induction]
use sby
depth 10
engine smtbmc yices
