#!/usr/bin/env bash
# Runs one Verilator command (dv/verilate.sh VERILATOR ARGS...) without --build, so that make
# compiles what changed. A generated file whose text is unchanged keeps its old time, and a
# mutant copy starts from the objects of the unmutated build (MUTANT_* below).
set -u

base_root=${MUTANT_BASE_ROOT:-}    # unmutated tree
copy_root=${MUTANT_COPY_ROOT:-}    # mutant copy
base_build=${MUTANT_BASE_BUILD:-}  # build folder of the unmutated tree
copy_build=${MUTANT_COPY_BUILD:-}  # build folder of the copy

# ARGUMENTS WITHOUT --build AND -j
args=()
mdir=""
while [ $# -gt 0 ]; do
  case $1 in
    --build) ;;
    -j) shift ;;
    --Mdir) mdir=$2; args+=("$1" "$2"); shift ;;
    *) args+=("$1") ;;
  esac
  shift
done
[ -n "$mdir" ] || { echo "verilate.sh: no --Mdir"; exit 1; }
mdir=$(mkdir -p "$mdir" && cd "$mdir" && pwd)

# OBJECTS OF THE UNMUTATED BUILD
subst=(cat)
if [ -n "$base_build" ] && [ -n "$copy_build" ] && [ "${mdir#"$copy_build"/}" != "$mdir" ]; then
  snap=$base_build/${mdir#"$copy_build"/}
  if ls "$snap"/*.o > /dev/null 2>&1; then
    rm -rf "$mdir"
    cp -rp "$snap" "$mdir"
    subst=(sed -e "s|$copy_build|$base_build|g" -e "s|$copy_root|$base_root|g")
  fi
fi

# TEXT AND TIME OF EVERY GENERATED FILE
declare -A sums stamps
for file in "$mdir"/*; do
  name=${file##*/}
  case $name in *.o | *.a | *.d | *.gch | *.tmp) continue ;; esac
  [ -f "$file" ] || continue
  sums[$name]=$(md5sum < "$file")
  stamps[$name]=$(stat -c %.9Y "$file")
done

"${args[@]}" || exit $?

# Verilator rewrites every file, so a file equal to the one before (paths of the copy aside)
# gets its old time back and make leaves its object alone.
for file in "$mdir"/*; do
  name=${file##*/}
  [ -n "${sums[$name]:-}" ] || continue
  if [ "$("${subst[@]}" < "$file" | md5sum)" = "${sums[$name]}" ]; then
    touch -d "@${stamps[$name]}" "$file"
  fi
done
