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
    if [ -f "$dir/results/asap7/bancroft/$unit.shell/1_2_yosys.v" ]; then
      echo "$dir/results/asap7/bancroft/$unit.shell/1_2_yosys.v"
      return 0
    fi
  done
  return 1
}

# the black boxes of a shell netlist, which instantiates each as <module>_abstract
black_boxes_of() {
  grep -oE '^  [A-Za-z_][A-Za-z0-9_]*_abstract[0-9]* ' "$1" | awk '{print $1}' | sort -u
}

# black_box_files <netlist> <folder>: for each black box of a shell, its own
# netlist from NETLIST_DIR and an adapter module <module>_abstract that
# instantiates it, written into the folder; prints "<module> <netlist> <adapter>"
black_box_files() {
  local shell=$1 folder=$2 cell module box adapter
  for cell in $(black_boxes_of "$shell"); do
    module=${cell%_abstract*}
    if [ "$cell" != "${module}_abstract" ]; then
      echo "$shell: $cell is one of several parameter sets of $module, which need a netlist each" >&2
      return 1
    fi
    box=$(netlist_of "$module") || { echo "no netlist of black box $module in NETLIST_DIR" >&2; return 1; }
    grep -q "^module $module(" "$box" || { echo "netlist $box has no module $module" >&2; return 1; }
    adapter=$folder/${cell}_adapter.v
    awk -v module="$module" -v cell="$cell" '
      /^module / { inside = index($0, "module " module "(") == 1; next }
      inside && /^endmodule/ { exit }
      inside && ($1 == "input" || $1 == "output") {
        name = $NF
        sub(/;$/, "", name)
        width = NF == 3 ? " " $2 : ""
        ports[++count] = $1 " wire" width " " name
        names[count] = name
      }
      END {
        if (count == 0) exit 1
        print "module " cell " ("
        for (i = 1; i <= count; i++) print "    " ports[i] (i < count ? "," : "")
        print ");"
        print ""
        print "  " module " u_box ("
        for (i = 1; i <= count; i++) print "      ." names[i] "(" names[i] ")" (i < count ? "," : "")
        print "  );"
        print ""
        print "endmodule"
      }' "$box" > "$adapter" || { echo "no ports of $module in $box" >&2; return 1; }
    echo "$module $box $adapter"
  done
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
