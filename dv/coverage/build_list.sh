# =============================================================================
# build_list.sh : coverage build list reader and unit pass rules
# =============================================================================
# Sourced by the coverage runner and by every unit's run script, so the pass
# rule of a unit test is written once, in the build list.

build_list_file=dv/coverage/builds.txt

# Fills the caller's associative array "entry" (keys NAME,KEY) and array
# "builds" in file order. On a bad list it returns 1 with the reason in
# build_list_error.
build_list_error=
read_build_list() {
  local file=${1:-$build_list_file} key value name= top
  if [ ! -f "$file" ]; then
    build_list_error="$file not found"
    return 1
  fi
  while read -r key value; do
    case $key in
      '' | '#'*) ;;
      build)
        read -r name top <<<"$value"
        builds+=("$name")
        entry[$name,top]=$top
        ;;
      stimulus | check | final)
        if [ -z "$name" ]; then
          build_list_error="entry before the first build in $file: $key $value"
          return 1
        fi
        entry[$name,$key]+="$value"$'\n'
        ;;
      threads | sources | runs | prepare | arguments | pass | known | timeout)
        if [ -z "$name" ]; then
          build_list_error="entry before the first build in $file: $key $value"
          return 1
        fi
        entry[$name,$key]="${entry[$name,$key]:+${entry[$name,$key]} }$value"
        ;;
      *)
        build_list_error="unparsed line in $file: $key $value"
        return 1
        ;;
    esac
  done <"$file"
}

# Evaluates the pass rule of one build with the caller's RC, LOG, DIR, RUN
# and BUILD, for example: RC=$rc LOG=$log unit_pass unit_guard
unit_pass() {
  local -A entry
  local builds=()
  if ! read_build_list; then
    echo "FAIL $1: $build_list_error"
    return 1
  fi
  if [ -z "${entry[$1,pass]:-}" ]; then
    echo "FAIL $1: no pass rule in $build_list_file"
    return 1
  fi
  (eval "${entry[$1,pass]}")
}

# Runs the final commands of one build, which compare its runs with each
# other and print their own PASS and FAIL lines, with the caller's BUILD and
# RUNS
unit_final() {
  local -A entry
  local builds=()
  local command status=0
  if ! read_build_list; then
    echo "FAIL $1: $build_list_error"
    return 1
  fi
  while IFS= read -r command; do
    [ -z "$command" ] || (eval "$command") || status=1
  done <<<"${entry[$1,final]:-}"
  return $status
}
