# ============================================================================
# pnr_libs.sh : slow-corner libraries and synthesis options
# ============================================================================

# Sourced by pnr.sh and pnr_gate.sh. The standard cells go first because the
# first library sets the time unit.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

libs=()
for group in AO INVBUF OA SIMPLE; do
  libs+=("$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz)
done
libs+=("$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
libs+=("$lib_dir"/fakeregfile_*.lib "$lib_dir"/fakeram7_*.lib)

lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done

# The cells that the ASAP7 platform of the flow excludes are excluded here too.
synth_flags=("${lib_flags[@]}" --same-polarity --reset rst_n
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*')
