# ASAP7 slow-corner libraries of the synthesis scripts

# Unpack the RVT SS libraries into $1 for ABC, which reads plain Liberty files
# only, list them in libs and name the flop library seq_lib. The caller gives not_run.
unpack_ss_libs() {
  local source=$FLOW_HOME/platforms/asap7/lib/NLDM name
  libs=()
  for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
    [ -f "$source/asap7sc7p5t_$name.lib.gz" ] || not_run "missing library $name"
    gzip -dc "$source/asap7sc7p5t_$name.lib.gz" >"$1/asap7sc7p5t_$name.lib"
    libs+=("$1/asap7sc7p5t_$name.lib")
  done
  seq_lib=$1/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  cp "$source/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$seq_lib" || not_run "missing library SEQ_RVT_SS"
  libs+=("$seq_lib")
}
