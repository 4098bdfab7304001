# sourced by the netlist scripts: finds a unit's netlist and the ASAP7 cell models

# NETLIST_DIR lists folders, each holding <unit>.v or a flow work folder's
# results/asap7/bancroft/<unit>/1_2_yosys.v, and the first match is taken
netlist_of() {
  local unit=$1 dir
  for dir in ${NETLIST_DIR:-}; do
    if [ -f "$dir/$unit.v" ]; then
      echo "$dir/$unit.v"
      return 0
    fi
    if [ -f "$dir/results/asap7/bancroft/$unit/1_2_yosys.v" ]; then
      echo "$dir/results/asap7/bancroft/$unit/1_2_yosys.v"
      return 0
    fi
  done
  return 1
}

# the PDK's behavioural models of the standard cells, read unchanged, and for a
# Verilator build (cell_models verilator) the flip-flops of
# dv/netlist/asap7_flops.v in place of the PDK's sequential cells
cell_models() {
  local dir=${ASAP7_VERILOG:-${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell}
  local groups="AO INVBUF OA SEQ SIMPLE"
  local group file
  if [ "${1:-}" = verilator ]; then
    groups="AO INVBUF OA SIMPLE"
    echo "$PWD/dv/netlist/asap7_flops.v"
  fi
  for group in $groups; do
    file=$(ls "$dir"/asap7sc7p5t_${group}_RVT_*.v 2> /dev/null | head -1)
    if [ -z "$file" ]; then
      echo "no ASAP7 cell models for $group in $dir" >&2
      return 1
    fi
    echo "$file"
  done
}

# the RTL file that holds a module
rtl_file_of() {
  grep -l "^module $1\b" $(cat rtl/bnc_top.f) 2> /dev/null | head -1
}
