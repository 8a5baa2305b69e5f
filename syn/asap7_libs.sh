# ASAP7 slow-corner libraries shared by the synthesis scripts

# Unpack the RVT SS libraries into $1, list them in libs and name the flop library seq_lib
# The caller provides not_run. ABC reads only plain Liberty files.
unpack_ss_libs() {
  local dir=$1
  local src_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
  local name src
  libs=()
  for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
    SIMPLE_RVT_SS_nldm_211120; do
    src=$src_dir/asap7sc7p5t_$name.lib.gz
    [ -f "$src" ] || not_run "missing library $name"
    gzip -dc "$src" >"$dir/asap7sc7p5t_$name.lib"
    libs+=("$dir/asap7sc7p5t_$name.lib")
  done
  seq_lib=$src_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  [ -f "$seq_lib" ] || not_run "missing library SEQ_RVT_SS"
  cp "$seq_lib" "$dir/"
  seq_lib=$dir/$(basename "$seq_lib")
  libs+=("$seq_lib")
}
