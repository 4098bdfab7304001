# sourced by dv/run_tests.sh and dv/mutants/run.sh
# A job starts only once 1.5 GB of memory is free, the most that a C++ compile
# or a simulation takes, or after ten minutes of waiting, so that a short
# shortage at the start does not hold the whole run to fewer slots.
wait_for_memory() {
  local waited=0 available
  while [ "$waited" -lt 600 ]; do
    available=$(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo 2> /dev/null)
    [ "${available:-1500000}" -ge 1500000 ] && return
    sleep 5
    waited=$((waited + 5))
  done
}
export -f wait_for_memory
