#!/usr/bin/env bash
# Unit and top-level test runner

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
test_list=${TEST_LIST:-$root/dv/tests.list}
build_root=${TEST_BUILD:-$root/build/test}
pattern=${TESTS:-}
jobs=${JOBS:-$(nproc)}
time_limit=${TEST_TIMEOUT:-600}
build_limit=${BUILD_TIMEOUT:-$time_limit}
sim_build=${SIM_BUILD:-}
sim_run=${SIM_RUN:-}
random_build=${SIM_RANDOM_BUILD:-}
random_run=${SIM_RANDOM_RUN:-}

if [[ -z $sim_run ]]; then
  echo "run_tests: SIM_RUN is not set, run through make test" >&2
  exit 2
fi

# Read the list: name, file list, top, seed, any +NAME=VALUE run options, an
# optional random-init=MODULE, then an optional known-issue marker and its reason
names=()
lists=()
tops=()
seeds=()
random_modules=()
plusargs=()
reasons=()
while read -r name list top seed rest; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  if [[ -z ${seed:-} ]]; then
    echo "run_tests: $test_list: incomplete line for $name" >&2
    exit 2
  fi
  if [[ -n $pattern ]] && ! [[ $name =~ $pattern ]]; then
    continue
  fi
  options=""
  while [[ ${rest:-} == +* ]]; do
    options+=" ${rest%% *}"
    [[ $rest == *" "* ]] && rest=${rest#* } || rest=""
  done
  random_module=""
  if [[ ${rest:-} == random-init=* ]]; then
    random_module=${rest%% *}
    random_module=${random_module#random-init=}
    [[ $rest == *" "* ]] && rest=${rest#* } || rest=""
  fi
  reason=""
  if [[ -n ${rest:-} ]]; then
    if [[ $rest != known-issue* ]]; then
      echo "run_tests: $test_list: unknown marker in '$rest' for $name" >&2
      exit 2
    fi
    reason=${rest#known-issue}
    reason=${reason# }
    reason=${reason:-no reason given}
  fi
  names+=("$name")
  lists+=("$root/$list")
  tops+=("$top")
  seeds+=("$seed")
  random_modules+=("$random_module")
  plusargs+=("$options")
  reasons+=("$reason")
done <"$test_list"

total=${#names[@]}

# Fill in the command templates for one test
expand() {
  local command=$1 index=$2 dir=$3 build=$4
  command=${command//@LIST@/${lists[$index]}}
  command=${command//@TOP@/${tops[$index]}}
  command=${command//@SEED@/${seeds[$index]}}
  command=${command//@NAME@/${names[$index]}}
  command=${command//@DIR@/$dir}
  command=${command//@BUILD@/$build}
  command=${command//@MODULE@/${random_modules[$index]}}
  printf '%s' "$command"
}

# Give tests that expand to the same build command one shared build, so a
# seed or a random-init module alone does not cost another compile
build_of=()
build_dirs=()
build_tests=()
declare -A build_index=()
for index in "${!names[@]}"; do
  command=$sim_build
  [[ -n ${random_modules[$index]} ]] && command+=" $random_build"
  key=$(expand "$command" "$index" "" @BUILD@)
  if [[ -z ${build_index[$key]+set} ]]; then
    label=${tops[$index]}
    [[ -n ${random_modules[$index]} ]] && label+=_random
    for other in "${build_dirs[@]}"; do
      if [[ $other == "$build_root/build/$label" ]]; then
        label+=_${#build_dirs[@]}
        break
      fi
    done
    build_index[$key]=${#build_dirs[@]}
    build_dirs+=("$build_root/build/$label")
    build_tests+=("$index")
  fi
  build_of[$index]=${build_index[$key]}
done

builds=${#build_dirs[@]}
echo "run_tests: $total tests, $builds builds, $jobs in parallel, ${build_limit} s limit for each build and ${time_limit} s for each run"

# Compile one shared build, leaving its outcome in result
build_one() {
  local number=$1
  local index=${build_tests[$number]}
  local dir=${build_dirs[$number]}
  local started=$SECONDS
  local outcome=passed status command=$sim_build

  [[ -n ${random_modules[$index]} ]] && command+=" $random_build"
  rm -rf "$dir"
  mkdir -p "$dir"

  if [[ ! -f ${lists[$index]} ]]; then
    echo "missing file list ${lists[$index]}" >"$dir/build.log"
    outcome=build-error
  elif [[ -n $sim_build ]]; then
    (cd "$dir" && timeout "$build_limit" bash -c "$(expand "$command" "$index" "$dir" "$dir")") \
      >"$dir/build.log" 2>&1 </dev/null
    status=$?
    if ((status == 124)); then
      outcome=timeout
    elif ((status != 0)); then
      outcome=build-error
    fi
  fi

  echo "$outcome" >"$dir/result"
  echo "run_tests: built $(basename "$dir"): $outcome ($((SECONDS - started)) s)"
}

# Run one test on its build, leaving its outcome in result
run_one() {
  local index=$1
  local name=${names[$index]}
  local dir=$build_root/$name
  local build=${build_dirs[${build_of[$index]}]}
  local started=$SECONDS
  local outcome status last_line
  local run_command=$sim_run

  # Start the named module from random register values
  if [[ -n ${random_modules[$index]} ]]; then
    run_command+=" $random_run"
  fi
  run_command+=${plusargs[$index]}

  rm -rf "$dir"
  mkdir -p "$dir"
  cp "$build/build.log" "$dir/build.log" 2>/dev/null
  outcome=$(cat "$build/result" 2>/dev/null || echo build-error)

  if [[ $outcome == passed ]]; then
    (cd "$dir" && timeout "$time_limit" bash -c "$(expand "$run_command" "$index" "$dir" "$build")") \
      >"$dir/sim.log" 2>&1 </dev/null
    status=$?
    last_line=$(grep -E '^TEST (PASSED|FAILED)' "$dir/sim.log" | tail -n 1)
    if ((status == 124)); then
      outcome=timeout
    elif ((status != 0)) || [[ $last_line != "TEST PASSED: $name" ]]; then
      outcome=failed
    fi
  fi

  echo "$outcome" >"$dir/result"
  echo "run_tests: finished $name: $outcome ($((SECONDS - started)) s)"
}

# Build and then run the tests of one build, one after another
build_and_run() {
  local number=$1 index note
  build_one "$number"
  for index in "${!names[@]}"; do
    ((build_of[index] == number)) || continue
    note=""
    [[ -n ${random_modules[$index]} ]] && note=", random start of ${random_modules[$index]}"
    [[ -n ${plusargs[$index]} ]] && note+=",${plusargs[$index]}"
    echo "run_tests: [$((index + 1))/$total] starting ${names[$index]} (seed ${seeds[$index]}$note)"
    run_one "$index"
  done
}

# Start each build as a job slot frees, so runs overlap the builds still going
running=0
for number in "${!build_dirs[@]}"; do
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
  index=${build_tests[$number]}
  echo "run_tests: [$((number + 1))/$builds] building $(basename "${build_dirs[$number]}") from ${lists[$index]#"$root"/}"
  build_and_run "$number" &
  running=$((running + 1))
done
wait

# Summarize in list order
passed=0
failed=0
known=0
for index in "${!names[@]}"; do
  name=${names[$index]}
  outcome=$(cat "$build_root/$name/result" 2>/dev/null || echo failed)
  if [[ $outcome == passed ]]; then
    passed=$((passed + 1))
  elif [[ -n ${reasons[$index]} ]]; then
    known=$((known + 1))
    echo "KNOWN ISSUE $name: $outcome (${reasons[$index]})"
  else
    failed=$((failed + 1))
    echo "FAILED $name: $outcome, see build/test/$name/"
  fi
done
if ((known > 0)); then
  echo "$known known-issue failures"
fi
echo "$passed passed, $failed failed"

if ((total == 0 || failed > 0)); then
  exit 1
fi
exit 0
