# ASAP7 libraries of the synthesis scripts

# Unpack the RVT libraries of corner $1 (SS or FF) into $2 for ABC and OpenSTA,
# list them in libs and name the flop library seq_lib. SS is the slow corner (WC
# in the flow) and FF the fast corner (BC), with the files the flow reads for
# them. The caller gives not_run.
unpack_libs() {
  local corner=$1 source=$FLOW_HOME/platforms/asap7/lib/NLDM name file
  libs=()
  for name in AO_RVT_${corner}_nldm_211120 INVBUF_RVT_${corner}_nldm_220122 OA_RVT_${corner}_nldm_211120 \
    SIMPLE_RVT_${corner}_nldm_211120; do
    file=$source/asap7sc7p5t_$name.lib.gz
    [ -f "$file" ] || not_run "missing library $name"
    gzip -dc "$file" >"$2/asap7sc7p5t_$name.lib"
    libs+=("$2/asap7sc7p5t_$name.lib")
  done
  seq_lib=$2/asap7sc7p5t_SEQ_RVT_${corner}_nldm_220123.lib
  cp "$source/asap7sc7p5t_SEQ_RVT_${corner}_nldm_220123.lib" "$seq_lib" || not_run "missing library SEQ_RVT_$corner"
  libs+=("$seq_lib")
}

# Unpack the slow-corner libraries into $1
unpack_ss_libs() {
  unpack_libs SS "$1"
}
