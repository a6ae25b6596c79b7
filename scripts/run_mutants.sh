#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the RTL and run its test
set -u
build=${BUILD:-build}/mutants
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.txt
jobs=${JOBS:-$(nproc)}
opt=${MUTANT_OPT:--O1}
TIMEFORMAT='%3U %3S'

# Run one step and add its CPU seconds (user plus system) to a record: file label command...
# The step's own error output stays on this function's error output.
timed() {
  local record=$1 label=$2 times status
  shift 2
  times=$(mktemp)
  { time "$@" 2>&4 4>&-; } 4>&2 2> "$times"
  status=$?
  awk -v label="$label" '{ printf "%s %.1f\n", label, $1 + $2 }' "$times" >> "$record"
  rm -f "$times"
  return $status
}

# Binary of a test configuration under one build folder
binary() {
  case $2 in
    model) echo "$1/model_selftest/sim" ;;
    unitrefit) echo "$1/unitrefit/sim" ;;
    unit | unitsmall) echo "$1/unit_$2/sim" ;;
    nlp | nlpwide) echo "$1/nlpunit_$2/sim" ;;
    *) echo "$1/sim_$2/sim" ;;
  esac
}

# Build one binary from the RTL copy under its build folder
build() {
  make --no-print-directory -s BUILD="$1" RTL_DIR="$1/rtl" SIM_OPT="$opt" "${@:3}" "$2"
}

# Print the class lists of one verilated folder with the testbench classes joined: folder
# At --output-groups 0 each file loads the precompiled header once, which took about
# 0.7 s per file over the 200 testbench classes of mid. So every class outside the root
# and the constant pool goes into one file per kind, and a mutant that changes root files
# alone recompiles only those. The joined file is rewritten only when its list changes.
join_classes() {
  local folder=$1 classes prefix kind list kept joined name
  classes=$(ls "$folder"/V*_classes.mk)
  prefix=${classes##*/}
  prefix=${prefix%_classes.mk}
  for kind in fast slow; do
    list=$(awk -v name="VM_CLASSES_${kind^^}" '$1 == name { on = 1; next }
      on && NF == 0 { on = 0 } on && $1 != "\\" { print $1 }' "$classes")
    kept=$(grep -e "^${prefix}___024root" -e "^${prefix}__ConstPool" <<< "$list")
    joined=$(grep -v -e "^${prefix}___024root" -e "^${prefix}__ConstPool" <<< "$list")
    name=${prefix}__joined_$kind
    if [ -n "$joined" ]; then
      printf '#include "%s.cpp"\n' $joined > "$folder/$name.cpp.new"
      if cmp -s "$folder/$name.cpp.new" "$folder/$name.cpp"; then
        rm "$folder/$name.cpp.new"
      else
        mv "$folder/$name.cpp.new" "$folder/$name.cpp"
      fi
      kept="$kept $name"
    fi
    echo "VM_CLASSES_${kind^^}="$kept
  done
}

# Compile and link one verilated folder with its testbench classes joined: folder
compile_joined() {
  local folder=$1 makefile lists
  makefile=$(ls "$folder"/V*.mk | grep -v _classes.mk)
  mapfile -t lists < <(join_classes "$folder")
  make -C "$folder" -f "${makefile##*/}" -j 2 OPT_FAST="$opt" OPT_GLOBAL=-O3 "${lists[@]}" sim
}

# Build one mutant binary: folder target base
# With a base binary, verilate alone, then take the base objects of every file that came
# out the same. The copies keep the base times, so make recompiles only the files that changed.
build_mutant() {
  local dir=$1 target=$2 base=$3 folder=${2%/sim} file copy
  if [ ! -x "$base" ]; then
    build "$dir" "$target"
    return
  fi
  build "$dir" "$target" SIM_MODE="--main --exe" SIM_ARGS="--output-groups 0" || return
  for file in "${base%/sim}"/*; do
    copy=$folder/${file##*/}
    if [ "$file" = "$base" ]; then
      continue
    elif [ ! -e "$copy" ]; then
      cp -p "$file" "$copy"
    elif cmp -s "$file" "$copy"; then
      touch -r "$file" "$copy"
    fi
  done
  compile_joined "$folder"
}

# Build one base binary: folder target
build_base() {
  build "$1" "$2" SIM_MODE="--main --exe" SIM_ARGS="--output-groups 0" && compile_joined "${2%/sim}"
}

# Run one mutant binary with bounded memory and wall time: limit binary arguments...
run_mutant() {
  local limit=$1
  shift
  (
    ulimit -v 8000000
    timeout "$limit" "$@"
  )
}

# Build one base binary: config
if [ "${1:-}" = --base ]; then
  target=$(binary "$build/base" "$2")
  echo "mutants: building the base binary of $2" >&2
  if ! timed "$build/base/cpu.txt" "base $2" build_base "$build/base" "$target" > "$build/base/$2.log" 2>&1; then
    echo "mutants: the base binary of $2 did not build, so its mutants build in full" >&2
  fi
  exit 0
fi

# Run one mutant: id file line test old new
if [ "${1:-}" = --one ]; then
  id=$2 file=$3 line=$4 test=$5 old=$6 new=$7
  dir=$build/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  # Keep only the logs of a finished mutant, because its build takes about 200 MB of disk
  trap 'find "$dir" -mindepth 1 -maxdepth 1 ! -name "*.log" ! -name cpu.txt -exec rm -rf {} +' EXIT
  cp -r rtl "$dir/rtl"
  if ! python3 scripts/apply_mutant.py "$dir/$file" "$line" "$old" "$new"; then
    echo "$id GONE"
    exit 0
  fi
  # Prove an equivalent mutant with eqy instead of running its test
  proof=dv/mutants/$id.eqy
  if [ -f "$proof" ]; then
    sed -e "s|@GOLD@|$(realpath rtl)|g" -e "s|@GATE@|$(realpath "$dir/rtl")|g" "$proof" > "$dir/$id.eqy"
    if TMPDIR=/tmp timed "$dir/cpu.txt" "$id proof" eqy -j 2 -f "$dir/$id.eqy" -d "$dir/eqy" > "$dir/eqy.log" 2>&1 \
      && grep -q "DONE (PASS" "$dir/eqy.log"; then
      echo "$id EQUIVALENT"
      echo "mutant: $id proved in $(awk '{ print $3 }' "$dir/cpu.txt") s of CPU" >&2
    else
      echo "$id SURVIVED"
    fi
    exit 0
  fi

  name=${test%@*}
  config=${test#*@}
  target=$(binary "$dir" "$config")
  base=$(binary "$build/base" "$config")

  # Build at -O1, because the compile of a mutant costs far more CPU than its run
  echo "mutant: $id building $target" >&2
  # Only a Verilator error on the mutated RTL takes the row out. A compiler or make
  # failure on the generated C++ is a fault of the run, never a verdict.
  if ! timed "$dir/cpu.txt" "$id build" build_mutant "$dir" "$target" "$base" > "$dir/build.log" 2>&1 \
    || [ ! -x "$target" ]; then
    if grep -q "^%Error" "$dir/build.log"; then
      echo "$id NOBUILD"
    else
      echo "$id BUILDFAIL"
    fi
    exit 0
  fi
  # Bound memory and time, so a mutant that hangs the simulator cannot take the machine.
  # The testbench's cycle watchdog decides a hang. The wall-clock limit only stops a
  # simulator that makes no progress in simulated time, and it never counts as a kill.
  # A waived row gets a short limit because it is reported as waived either way.
  limit=${MUTANT_TIMEOUT:-1800}
  if grep -q "^$id " "$waivers" 2>/dev/null; then
    limit=${MUTANT_WAIVED_TIMEOUT:-60}
  fi
  # Stop the top-level testbench at its first error, which is enough to kill a mutant.
  # The runs of M16 and M21 to M26 took 577 s of CPU up to the default 20 errors and
  # 259 s up to the first. The unit testbenches ignore the option.
  echo "mutant: $id running $test" >&2
  start=$(date +%s)
  timed "$dir/cpu.txt" "$id run" run_mutant "$limit" "$target" +TEST="$name" +SEED=1 +seed=1 \
    +verilator+seed+1 +verilator+rand+reset+2 +MAXERRORS=1 > "$dir/run.log" 2>&1
  status=$?
  cpu=$(awk '{ printf "%s%s %s s", sep, $2, $3; sep = ", " }' "$dir/cpu.txt")
  echo "mutant: $id finished in $(($(date +%s) - start)) s with status $status ($cpu of CPU)" >&2
  # Statuses 125 to 127 come from timeout or the shell, so the test never ran
  if [ $status -eq 124 ] || [ $status -ge 128 ]; then
    echo "$id HANG"
  elif [ $status -ge 125 ]; then
    echo "$id RUNFAIL"
  elif [ $status -ne 0 ] || ! grep -q "^TEST $name PASSED" "$dir/run.log"; then
    echo "$id KILLED"
  else
    echo "$id SURVIVED"
  fi
  exit 0
fi

mkdir -p "$build"
rows=$(($(wc -l < "$table") - 1))

# Build the unmutated binary of every configuration that several mutants share. Its
# files are not grouped, so that a mutant recompiles only the files its change touches.
rm -rf "$build/base"
mkdir -p "$build/base"
cp -r rtl "$build/base/rtl"
shared=$(tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line class test old new; do
  [ -f "dv/mutants/$id.eqy" ] || echo "${test#*@}"
done | sort | uniq -d)
printf '%s\n' $shared | xargs -r -n 1 -P "$jobs" "$0" --base
echo "mutants: running $rows mutants, $jobs at a time"
tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line class test old new; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
done | xargs -0 -n 6 -P "$jobs" "$0" --one | sort > "$build/results.txt"

# Report every row and fail on a missing, undecided or unwaived result
status=0
[ "$(wc -l < "$build/results.txt")" -eq "$rows" ] || { echo "mutants: results missing"; status=1; }
while read -r id verdict; do
  reason=$(grep "^$id " "$waivers" 2>/dev/null | cut -d' ' -f2-)
  case $verdict in
    KILLED) echo "$id killed" ;;
    EQUIVALENT) echo "$id proved equivalent by eqy ($id.eqy)" ;;
    GONE | NOBUILD) echo "$id $verdict (not run and not counted, the row stays in the table)" ;;
    SURVIVED | HANG)
      if [ -n "$reason" ]; then
        echo "$id $verdict, waived: $reason"
      else
        echo "$id $verdict"
        status=1
      fi
      ;;
    *) echo "$id $verdict"; status=1 ;;
  esac
done < "$build/results.txt"

# Sum the CPU seconds of each kind of step
cut -d' ' -f1 "$build/results.txt" | sed "s|.*|$build/&/cpu.txt|" | xargs cat "$build/base/cpu.txt" 2>/dev/null \
  > "$build/cpu.txt"
awk '{ kind = $1 == "base" ? "base" : $2; cpu[kind] += $3; count[kind]++ }
  END { printf "mutants: CPU seconds: %d base builds %.0f, %d mutant builds %.0f, %d runs %.0f, %d proofs %.0f\n",
    count["base"], cpu["base"], count["build"], cpu["build"], count["run"], cpu["run"], count["proof"], cpu["proof"] }' \
  "$build/cpu.txt"
rm -rf "$build/base"
echo "mutants: $(grep -c KILLED "$build/results.txt") killed and $(grep -c EQUIVALENT "$build/results.txt") proved equivalent of $rows"
exit $status
