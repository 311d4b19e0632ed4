#!/usr/bin/env bash
# Verilator in place of verilator --build for a mutant copy: dv/mutants/vl_reuse.sh ARGS...
# Starts from the objects of the unmutated build and compiles only generated files that changed.
set -u

verilator=${MUTANT_VERILATOR:-verilator}
base_root=${MUTANT_BASE_ROOT:-}    # unmutated tree
copy_root=${MUTANT_COPY_ROOT:-}    # mutant copy
base_build=${MUTANT_BASE_BUILD:-}  # build folder of the unmutated tree
copy_build=${MUTANT_COPY_BUILD:-}  # build folder of the copy

# ARGUMENTS WITHOUT --build AND -j
args=()
mdir=""
make_jobs=1
while [ $# -gt 0 ]; do
  case $1 in
    --build) ;;
    -j) make_jobs=$2; shift ;;
    --Mdir) mdir=$2; args+=("$1" "$2"); shift ;;
    *) args+=("$1") ;;
  esac
  shift
done
[ -n "$mdir" ] || { echo "vl_reuse.sh: no --Mdir"; exit 1; }
mdir=$(mkdir -p "$mdir" && cd "$mdir" && pwd)

# OBJECTS OF THE UNMUTATED BUILD
snap=""
if [ -n "$base_build" ] && [ -n "$copy_build" ] && [ "${mdir#"$copy_build"/}" != "$mdir" ]; then
  snap=$base_build/${mdir#"$copy_build"/}
  if ls "$snap"/*.o > /dev/null 2>&1; then
    rm -rf "$mdir"
    cp -rp "$snap" "$mdir"
  else
    snap=""
  fi
fi

"$verilator" "${args[@]}" || exit $?

# Verilator rewrites every file, so a file equal to the unmutated one (paths aside) gets its
# old time back and make leaves its object alone.
if [ -n "$snap" ]; then
  for file in "$mdir"/*; do
    name=${file##*/}
    case $name in *.o | *.a | *.d | *.gch | *.tmp) continue ;; esac
    [ -f "$snap/$name" ] || continue
    if sed -e "s|$copy_build|$base_build|g" -e "s|$copy_root|$base_root|g" "$file" |
      cmp -s - "$snap/$name"; then
      touch -r "$snap/$name" "$file"
    fi
  done
fi

mk=$(ls "$mdir"/V*.mk | grep -v '_classes\.mk$' | head -n 1)
make -C "$mdir" -f "${mk##*/}" -s --no-print-directory -j "$make_jobs"
