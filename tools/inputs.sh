# sourced by the synthesis, layout and equivalence scripts
# flow folder of OpenROAD-flow-scripts
if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms" ]; then
  echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts" >&2
  exit 2
fi
platform=${PLATFORM_DIR:-$FLOW_HOME/platforms/asap7}
lib_dir=$platform/lib/NLDM
dont_use='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*'

config_defines() {
  case $1 in
    default) echo "" ;;
    16k) echo "HFPS_CFG_16K" ;;
    *) echo "unknown configuration $1" >&2; return 1 ;;
  esac
}

# sources in elaboration order, the top last
write_file_list() {
  local root=$1
  echo "$root/rtl/hfps_pkg.sv"
  ls "$root"/rtl/common/*.sv
  ls "$root"/rtl/hfps_*.sv | grep -v -e '/hfps_pkg\.sv$' -e '/hfps_top\.sv$'
  echo "$root/rtl/hfps_top.sv"
}

# slow corner, RVT, macros last
write_lib_list() {
  local group
  for group in AO INVBUF OA SIMPLE SEQ; do
    ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | grep -v '_250407' | head -1
  done
  ls "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib
}
