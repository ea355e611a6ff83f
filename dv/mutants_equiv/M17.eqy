# M17 is equivalent: saturating at the top code gives that same code whether the compare is
# > or >=. Run from the repository root after scripts/mutants.py run has made build/mutants/M17.
[gold]
read_slang rtl/pkg/mtp_pkg.sv rtl/obs/mtp_obs_dc.sv --top mtp_obs_dc
prep -top mtp_obs_dc

[gate]
read_slang build/mutants/M17/rtl/pkg/mtp_pkg.sv build/mutants/M17/rtl/obs/mtp_obs_dc.sv --top mtp_obs_dc
prep -top mtp_obs_dc

[strategy sby]
use sby
depth 2
engine smtbmc yices
