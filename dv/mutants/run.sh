#!/usr/bin/env bash
# usage: run.sh               every row of the table
#        run.sh job ID BUILD TEST
#
# Every row is planted by plant.py in one copy of the repository under the
# build folder, behind the run-time selector +MUTANT=ID. The copy is built
# once per testbench and variant (cn-gf32, cn-gf64, top-gf32, top-gf64), and
# once per demodulator unit testbench that a row names (dm-ctrl, dm-out...). Each
# build lists the rows whose lines it elaborates, each row's test runs on every
# such build of its testbench, and the row is killed when its test fails on
# one of them. The same tests run first without a selector and must pass. A
# row whose note claims equivalence is proved again by prove.sh.
#
# Environment: MUT_BUILD (build folder), MUT_JOBS (runs at once), TB_JOBS
# (compile jobs of a build), MUT_BUILDS (builds to make, the decoder's four and
# the demodulator's named by the table unless given),
# MUT_BUILD_LIMIT and MUT_RUN_LIMIT (wall-clock
# seconds), MUT_SEED, MUT_RECORD=0 to leave the table alone, PYTHON_ENV (the
# project's Python environment, build/venv unless given).

set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${MUT_BUILD:-$root/build/mut}
jobs=${MUT_JOBS:-6}
tb_jobs=${TB_JOBS:-3}
build_limit=${MUT_BUILD_LIMIT:-3600}
run_limit=${MUT_RUN_LIMIT:-900}
seed=${MUT_SEED:-11}
cn_seed=7
record=${MUT_RECORD:-1}
python_env=${PYTHON_ENV:-$root/build/venv}
python=$python_env/bin/python
dm_seeds=(front:3 detect:3 timing:3 carrier:3 corr:11 decide:11 out:11 ctrl:5)

mkdir -p "$build"
build=$(cd "$build" && pwd)
case "$build/" in
  "$root/" | "$root/rtl/"* | "$root/dv/"*)
    echo "run.sh: build folder $build would overwrite product files" >&2
    exit 2
    ;;
esac
tree=$build/tree

if [[ ! -x "$python" ]]; then
  echo "run.sh: no Python environment in $python_env, make python-env makes it" >&2
  exit 2
fi
if [[ -z "${MUT_BUILDS:-}" ]]; then
  dm_builds=$("$python" "$here/table.py" dm-builds) || exit 2
  MUT_BUILDS="cn-gf32 cn-gf64 top-gf32 top-gf64 $dm_builds"
fi
read -r -a builds <<<"$MUT_BUILDS"

binary_of() {
  case "$1" in
    top-*) echo "$build/top/tb/${1#top-}/obj/Vfk_tb" ;;
    cn-*) echo "$build/cn/${1#cn-}/obj/Vfk_cn_unit_tb" ;;
    dm-front | dm-detect | dm-timing | dm-carrier) echo "$build/dm/front/${1#dm-}/obj/Vtb" ;;
    dm-corr | dm-decide | dm-out) echo "$build/dm/unit/${1#dm-}/obj/Vfk_dm_tb" ;;
    dm-ctrl) echo "$build/dm/ctrl/obj/Vfk_dm_ctrl_tb" ;;
  esac
}

# the seed of each demodulator unit testbench is that of its make target
dm_seed() {
  local entry
  for entry in "${dm_seeds[@]}"; do
    [[ "${entry%%:*}" == "${1#dm-}" ]] && echo "${entry#*:}" && return
  done
  echo 1
}

# sub-makes take only the variables given here
submake() {
  timeout "$1" env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS -u MAKELEVEL -u VARIANT -u SEED \
    -u BUILD -u TESTS -u TB_JOBS make -C "$tree" PYTHON_ENV="$python_env" \
    PYTHON_REQUIREMENTS="$root/requirements.txt" "${@:2}"
}

# one run: a row on a build, or the unchanged copy when ID is "none"
run_job() {
  local id=$1 name=$2 test=$3
  local log=$build/runs/$id-$name-$test.log
  local selector=()
  local start=$SECONDS
  local rc status evidence
  [[ "$id" != "none" ]] && selector=("+MUTANT=$id")
  rm -f "$log"

  case "$name" in
    top-*)
      local variant=${name#top-}
      local spec=$test${selector:+:${selector[0]}}
      submake "$run_limit" BUILD="$build/top" VARIANT="$variant" SEED="$seed" TB_JOBS=1 \
        TESTS="$spec" test-top >"$log.make" 2>&1
      rc=$?
      local tag=${spec//+/}
      tag=${tag//:/_}
      cp "$build/top/tb/$variant/logs/${tag//=/-}.log" "$log" 2>/dev/null
      ;;
    cn-*)
      local folder=$build/runs/$id-$name
      mkdir -p "$folder"
      (cd "$folder" && timeout "$run_limit" "$(binary_of "$name")" +seed=$cn_seed \
        +verilator+rand+reset+2 +verilator+seed+$cn_seed +verilator+quiet \
        "${selector[@]}" >"$log" 2>&1)
      rc=$?
      ;;
    dm-*)
      local folder=$build/runs/$id-$name
      local unit_seed
      unit_seed=$(dm_seed "$name")
      mkdir -p "$folder"
      (cd "$folder" && timeout "$run_limit" "$(binary_of "$name")" +seed=$unit_seed \
        +verilator+rand+reset+2 +verilator+seed+$unit_seed +verilator+quiet \
        "${selector[@]}" >"$log" 2>&1)
      rc=$?
      ;;
  esac

  # the demodulator's testbenches end with their own verdict lines
  local fail_pattern="^TEST $test FAILED|^ERROR |^FAIL |passed, [1-9][0-9]* failed\$|Assertion failed"
  local pass_pattern="^TEST $test PASSED\$|^[0-9]+ passed, 0 failed\$"
  if [[ "$name" == dm-* ]]; then
    fail_pattern="$fail_pattern|^fk_dm_[a-z]+_tb: (FAIL|mismatch|watchdog)"
    pass_pattern="$pass_pattern|^fk_dm_[a-z]+_tb: PASS(ED)?\$"
  fi

  # a failure printed by the testbench, a checker or the watchdog is a kill
  if [[ $rc -eq 124 ]]; then
    status=timeout
    evidence="run past ${run_limit}s"
  elif [[ ! -s "$log" ]]; then
    status=error
    evidence="exit $rc and no log"
  elif [[ "$id" != "none" ]] && ! grep -q "^MUTANT $id live" "$log"; then
    status=error
    evidence="the selector reached no line of this build"
  else
    evidence=$(grep -m 1 -E "$fail_pattern" "$log")
    if [[ -n "$evidence" ]]; then
      status=killed
    elif [[ $rc -eq 0 ]] && grep -qE "$pass_pattern" "$log"; then
      status=survived
    else
      status=error
      evidence="exit $rc without a verdict of the testbench"
    fi
  fi
  [[ "$id" == "none" && "$status" == "survived" ]] && status=pass
  [[ "$id" == "none" && "$status" == "killed" ]] && status=fail
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$name" "$test" "$status" "$((SECONDS - start))" \
    "${evidence//$'\t'/ }" >"$log.result"
  echo "$id $name $test: $status ($((SECONDS - start))s) $evidence"
}

# The mutant builds compile their C++ at -O1, which takes about 40 % less time
# than -O2 on the testbench's test program, a single coroutine of some 100,000
# lines. The tests then run about a tenth slower. At -O0 they ran seven times
# slower.
#
# A planted line can draw a width warning that the product line does not (a
# sized constant under the selector's ?:), so warnings do not stop the
# demodulator's builds.
build_one() {
  local name=$1
  local log=$build/logs/build-$1.log
  local start=$SECONDS
  case "$name" in
    top-*)
      submake "$build_limit" BUILD="$build/top" VARIANT="${name#top-}" TB_JOBS="$tb_jobs" \
        TB_OPT_FAST=-O1 tb-build >"$log" 2>&1
      ;;
    cn-*)
      submake "$build_limit" -f dv/unit/cn/cn.mk CN_BUILD="$build/cn" CN_JOBS="$tb_jobs" \
        "$(binary_of "$name")" >"$log" 2>&1
      ;;
    dm-front | dm-detect | dm-timing | dm-carrier)
      submake "$build_limit" -f dv/unit/dm/dm_unit.mk DM_FRONT_BUILD="$build/dm/front" \
        DM_FRONT_VERILATOR="verilator -Wno-fatal" DM_FRONT_JOBS="$tb_jobs" \
        "$(binary_of "$name")" >"$log" 2>&1
      ;;
    dm-corr | dm-decide | dm-out)
      submake "$build_limit" -f dv/unit/dm/dm_unit.mk DM_UNIT_BUILD="$build/dm/unit" \
        DM_UNIT_VERILATOR="verilator -Wno-fatal" DM_UNIT_JOBS="$tb_jobs" \
        "$(binary_of "$name")" >"$log" 2>&1
      ;;
    dm-ctrl)
      submake "$build_limit" -f dv/unit/dm/dm_unit.mk DM_CTRL_BUILD="$build/dm/ctrl" \
        DM_CTRL_JOBS="$tb_jobs" "$(binary_of "$name")" >"$log" 2>&1
      ;;
    *)
      echo "run.sh: no build $name" >"$log"
      false
      ;;
  esac
  local rc=$?
  echo "$rc" >"$build/logs/build-$name.rc"
  echo "mutants: build $name exit $rc in $((SECONDS - start))s"
}

if [[ "${1:-}" == "job" ]]; then
  [[ $# -eq 4 ]] || { echo "usage: run.sh job ID BUILD TEST" >&2; exit 2; }
  run_job "$2" "$3" "$4"
  exit 0
fi
[[ $# -eq 0 ]] || { echo "usage: run.sh | run.sh job ID BUILD TEST" >&2; exit 2; }

started=$SECONDS
mkdir -p "$build/logs" "$build/runs"
rm -f "$build"/runs/*.result "$build/jobs.txt" "$build/results.tsv"

# copy of the working tree with every row planted; files that did not change
# keep their times, so a second run rebuilds only what the table changed
stage=$build/stage
rm -rf "$stage"
mkdir -p "$stage"
(cd "$root" && git ls-files -z -co --exclude-standard |
  tar --null --ignore-failed-read -T - -cf - 2>/dev/null) | tar -C "$stage" -xf - || {
  echo "mutants: the working tree could not be copied"
  exit 2
}
skip=""
attempt=0
while :; do
  rm -rf "$stage.planted"
  cp -a "$stage" "$stage.planted"
  "$python" "$here/plant.py" "$stage.planted" --skip "$skip" >"$build/plant.tsv" || {
    echo "mutants: the rows could not be planted"
    exit 2
  }
  for id in ${skip//,/ }; do
    printf '%s\tno-build\t\tthe copy with this row planted did not build\n' "$id" >>"$build/plant.tsv"
  done
  mkdir -p "$tree"
  rsync -rlpc --delete "$stage.planted/" "$tree/"

  # builds side by side, the CN builds one after the other as they share their model
  # objects, and so do the demodulator's
  rm -f "$build"/logs/build-*.rc
  cn_builds=()
  dm_builds=()
  for name in "${builds[@]}"; do
    case "$name" in
      cn-*) cn_builds+=("$name") ;;
      dm-*) dm_builds+=("$name") ;;
      *) build_one "$name" & ;;
    esac
  done
  (for name in "${cn_builds[@]}"; do build_one "$name"; done) &
  (for name in "${dm_builds[@]}"; do build_one "$name"; done) &
  wait
  failed=""
  for name in "${builds[@]}"; do
    rc=$(cat "$build/logs/build-$name.rc" 2>/dev/null || echo 1)
    [[ $rc -ne 0 ]] && failed="$failed $name:$rc"
  done
  printf '%s\n' $failed >"$build/builds-failed.txt"
  [[ -z "$failed" ]] && break

  # rows named by a build error leave the copy, once
  culprits=$("$python" "$here/table.py" culprits "$build/plant.tsv" "$build"/logs/build-*.log)
  if [[ $attempt -ge 1 || -z "$culprits" ]]; then
    break
  fi
  skip=$culprits
  attempt=1
  echo "mutants: rows $skip stop the build, building again without them"
done
rm -rf "$stage" "$stage.planted"

# rows whose lines each build elaborates
for name in "${builds[@]}"; do
  binary=$(binary_of "$name")
  : >"$build/sites-$name.txt"
  [[ " $failed " == *" $name:"* || ! -x "$binary" ]] && continue
  case "$name" in
    top-*) (cd "$build" && timeout 300 "$binary" +MUTANT_SITES +TEST=smoke +CYCLES=1 \
      +CODES="$tree/dv/tests/cases/${name#top-}" +OUTDIR="$build/logs" >"$build/logs/sites-$name.log" 2>&1) ;;
    cn-* | dm-*) (cd "$build" && timeout 300 "$binary" +MUTANT_SITES +verilator+quiet \
      >"$build/logs/sites-$name.log" 2>&1) ;;
  esac
  grep -oE '^MUTANT SITE m[0-9]+' "$build/logs/sites-$name.log" | cut -d' ' -f3 | sort -u \
    >"$build/sites-$name.txt"
done

# unchanged copy first, then every planted row on every build that has its line
"$python" "$here/table.py" jobs "$build" "${builds[@]}" >"$build/jobs.txt" || exit 2
echo "mutants: $(grep -vc '^none' "$build/jobs.txt") mutant runs and $(grep -c '^none' "$build/jobs.txt") baseline runs, ${jobs} at once"
MUT_BUILD=$build xargs -P "$jobs" -L 1 bash "$here/run.sh" job <"$build/jobs.txt" \
  >"$build/logs/runs.log" 2>&1
cat "$build"/runs/*.result >"$build/results.tsv" 2>/dev/null

# rows noted as equivalent are proved again on every variant that uses their line
rm -f "$build"/prove/*.result
for id in $("$python" "$here/table.py" equivalent); do
  for name in "${builds[@]}"; do
    grep -qx "$id" "$build/sites-$name.txt" || continue
    variant=${name#*-}
    [[ -f "$build/prove/$id-$variant.result" ]] && continue
    mkdir -p "$build/prove"
    if MUT_BUILD=$build bash "$here/prove.sh" "$id" "$variant" >"$build/logs/prove-$id-$variant.log" 2>&1; then
      echo proved >"$build/prove/$id-$variant.result"
    else
      echo "not proved" >"$build/prove/$id-$variant.result"
    fi
    echo "mutants: $id on $variant $(cat "$build/prove/$id-$variant.result")"
  done
done

echo "mutants: wall time $((SECONDS - started))s"
record_flag=()
[[ $record -eq 1 ]] && record_flag=(--record)
"$python" "$here/table.py" summary "$build" "${builds[@]}" "${record_flag[@]}" | tee "$build/summary.txt"
exit "${PIPESTATUS[0]}"
