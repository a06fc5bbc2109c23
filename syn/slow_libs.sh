# Slow-corner cell libraries for the yosys scripts, sourced from the repository root

# Unpack the slow-corner RVT cell libraries into DIR and list them in libs as -liberty arguments
# Usage: unpack_slow_libs SCRIPT_NAME DIR
unpack_slow_libs() {
  local name=$1 dir=$2 group src dst
  local lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
  libs=""
  for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
    SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
    src=$lib_dir/asap7sc7p5t_$group.lib
    dst=$dir/$group.lib
    if [ -f "$src.gz" ]; then
      gunzip -c "$src.gz" >"$dst"
    elif [ -f "$src" ]; then
      cp "$src" "$dst"
    else
      echo "$name: missing cell library $src"
      return 1
    fi
    libs="$libs -liberty $dst"
  done
}
