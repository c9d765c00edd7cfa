#!/usr/bin/env bash
# Gate-level checks of a synthesized kf_tm_top netlist
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
netlist="${1:-}"
build="${GATE_BUILD:-$root/build/gate}"
tests="${GATE_TESTS:-dv/tests/test_path.py::test_unicast_full_rate dv/tests/test_path.py::test_forward_mask dv/tests/test_ddt.py::test_copies_same_cycle[prp]}"
jobs="${GATE_JOBS:-2}"
# The C++ is built without optimization by default. The model is large and
# the tests are short, and unoptimized files compile in minutes.
opt="${GATE_OPT:--O0}"
python="${PYTHON:-python3}"

fail() {
  echo "gate: FAIL, $*"
  exit 1
}

# Inputs and tools
[ -n "$netlist" ] || fail "no netlist given"
[ -f "$netlist" ] || fail "netlist $netlist missing, run make synth first"
[ -n "${PDK_ROOT:-}" ] || fail "PDK_ROOT is not set"
for tool in iverilog vvp yosys verilator "$python"; do
  command -v "$tool" >/dev/null || fail "missing tool $tool"
done
[ -x /usr/bin/time ] || fail "missing /usr/bin/time"
netlist="$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")"
cells="$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell"
srams="$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram"
cell_lib="$cells/lib/sg13g2_stdcell_typ_1p20V_25C.lib"
sram_cores=("$srams/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v"
  "$srams/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v")
for file in "$cells/verilog/sg13g2_stdcell.v" "$cells/verilog/sg13g2_udp.v" "$cell_lib" "${sram_cores[@]}"; do
  [ -f "$file" ] || fail "PDK file $file missing"
done

rm -rf "$build/reset" "$build/gates" "$build/top"
mkdir -p "$build/reset" "$build/gates" "$build/top"
echo "gate: netlist $netlist, $(md5sum < "$netlist" | cut -c1-32), written $(date -r "$netlist" '+%F %T')"
status=0

# Wall time and peak memory of one step, appended to its log
measure() {
  local log="$1"
  shift
  /usr/bin/time -o "$log.time" -f "%e s, %M KB peak" "$@" > "$log" 2>&1
  local rc=$?
  cat "$log.time" >> "$log"
  return $rc
}

# Reset from X in Icarus with the kit's cell and macro models. The SRAM
# models need FUNCTIONAL, because their timing view drives the memory only
# through specify-block delays, which -gno-specify leaves out.
cd "$root"
if ! measure "$build/reset/compile.log" iverilog -g2012 -gno-specify -DFUNCTIONAL -s tb_gate_reset \
  -o "$build/reset/tb_gate_reset.vvp" -y "$srams/verilog" -Y .v \
  rtl/common/kf_tm_pkg.sv dv/gate/tb_gate_reset.sv "$netlist" \
  "$cells/verilog/sg13g2_stdcell.v" "$cells/verilog/sg13g2_udp.v" "${sram_cores[@]}"; then
  grep -v "sorry: ifnone" "$build/reset/compile.log" | tail -n 20
  echo "gate: reset from X FAIL, Icarus did not compile the netlist"
  status=1
else
  echo "gate: Icarus compile $(tail -n 1 "$build/reset/compile.log")"
  measure "$build/reset/run.log" vvp -n "$build/reset/tb_gate_reset.vvp"
  rc=$?
  grep "^tb_gate_reset\|^  o_\|FATAL" "$build/reset/run.log" | head -n 60
  echo "gate: Icarus run $(tail -n 1 "$build/reset/run.log")"
  if [ $rc -ne 0 ] || ! grep -q "tb_gate_reset: PASS" "$build/reset/run.log"; then
    echo "gate: reset from X FAIL (exit $rc, see $build/reset/run.log)"
    status=1
  else
    echo "gate: reset from X pass"
  fi
fi

# Netlist for Verilator with every kit cell replaced by its Liberty function.
# Units that the synthesis marks keep_hierarchy stay modules. The macros stay
# black boxes here and take the kit's models in Verilator.
{
  echo "read_liberty -ignore_miss_func $cell_lib"
  for lib in "$srams"/lib/*_typ_1p20V_25C.lib; do
    echo "read_liberty -lib $lib"
  done
  echo "read_verilog $netlist"
  echo "hierarchy -check -top kf_tm_top"
  echo "flatten"
  echo "select -assert-none t:sg13g2_*"
  echo "opt_clean -purge"
  echo "check -assert"
  echo "stat"
  echo "write_verilog -noattr $build/gates/kf_tm_top_gates.v"
} > "$build/gates/cells.ys"
if ! measure "$build/gates/yosys.log" yosys -q -l "$build/gates/yosys.full.log" -s "$build/gates/cells.ys"; then
  tail -n 20 "$build/gates/yosys.full.log"
  fail "Yosys could not read the netlist (see $build/gates/yosys.full.log)"
fi
echo "gate: Yosys cell expansion $(tail -n 1 "$build/gates/yosys.log")"

# Top-level testbench on that netlist. The cover points and the
# bound assertions refer to RTL modules, so only the testbench itself is used.
# Verilator writes the C++ first and make compiles it after, so that its own
# memory is freed before the compilers start.
if ! measure "$build/top/verilator.log" verilator --cc --exe --main --timing -Wno-fatal -Wno-lint -Wno-style \
  -DFUNCTIONAL --x-assign unique --x-initial unique \
  -y "$srams/verilog" "${sram_cores[@]}" \
  rtl/common/kf_tm_pkg.sv dv/top/tb_pkg.sv dv/top/tb_top.sv "$build/gates/kf_tm_top_gates.v" \
  --top tb_top -Mdir "$build/top/obj" -o Vtb_top; then
  grep "%Error" "$build/top/verilator.log" | head -n 20
  fail "Verilator could not read the netlist (see $build/top/verilator.log)"
fi
echo "gate: Verilator $(tail -n 1 "$build/top/verilator.log")"
if ! measure "$build/top/compile.log" make -C "$build/top/obj" -f Vtb_top.mk -j "$jobs" \
  OPT_FAST="$opt" OPT_SLOW="$opt" OPT_GLOBAL="$opt" Vtb_top; then
  grep -i "error" "$build/top/compile.log" | head -n 20
  fail "the C++ of the testbench did not compile (see $build/top/compile.log)"
fi
echo "gate: C++ compile $(tail -n 1 "$build/top/compile.log")"

# shellcheck disable=SC2086
if ! measure "$build/top/pytest.log" env KFTM_BUILD="$build/top" KFTM_PREBUILT=1 \
  "$python" -m pytest -v -p no:cacheprovider $tests; then
  status=1
fi
grep -E "PASSED|FAILED|ERROR|passed|failed|error" "$build/top/pytest.log" | tail -n 20
echo "gate: tests $(tail -n 1 "$build/top/pytest.log")"
for log in "$build"/top/runs/*.log; do
  [ -f "$log" ] && echo "gate: $(basename "$log" .log) ended at cycle $(sed -n 's/^done //p' "$log" | grep . || echo "none, no done line")"
done

if [ $status -ne 0 ]; then
  echo "gate: FAIL"
else
  echo "gate: pass"
fi
exit $status
