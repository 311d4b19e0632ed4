#!/usr/bin/env bash
# Runs one Verilator command (dv/verilate.sh VERILATOR ARGS...) without --build, so that make
# compiles what changed. A mutant copy starts from the objects of the unmutated build (MUTANT_*
# below).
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
    --Mdir) mdir=$2; shift ;;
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
  if ls "$snap"/*.o > /dev/null 2>&1 && ! ls "$mdir"/*.o > /dev/null 2>&1; then
    rm -rf "$mdir"
    cp -rp "$snap" "$mdir"
    subst=(sed -e "s|$copy_build|$base_build|g" -e "s|$copy_root|$base_root|g")
  fi
fi

# Verilator writes into a folder of its own, and each file that changed then replaces the old one
# in one rename, so a reader of the build folder never sees a file half written. A file whose
# text is unchanged (paths of the copy aside) keeps its old time, and make leaves its object alone.
fresh=$mdir.new
rm -rf "$fresh"
"${args[@]}" --Mdir "$fresh" || { rm -rf "$fresh"; exit 1; }
for file in "$fresh"/*; do
  name=${file##*/}
  old=$mdir/$name
  if [ -f "$old" ] && cmp -s "$file" "$old"; then
    continue
  fi
  if [ -f "$old" ] && "${subst[@]}" < "$file" | cmp -s - "$old"; then
    touch -r "$old" "$file"
  fi
  mv -f "$file" "$old"
done
rm -rf "$fresh"
