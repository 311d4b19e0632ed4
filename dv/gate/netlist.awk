# Every module of the netlist other than its top takes the top's name as a prefix, so that the
# netlist shares a build with RTL units whose modules have the same names.
function renamed(name) {
  if (substr(name, 1, 1) == "\\") return "\\" top "__" substr(name, 2)
  return top "__" name
}

function replace_first(line, old, new,    at) {
  at = index(line, old)
  return substr(line, 1, at - 1) new substr(line, at + length(old))
}

# FIRST PASS: MODULE NAMES
FNR == NR {
  if ($1 == "module") {
    name = $2
    sub(/\(.*/, "", name)
    if (name != top) defined[name] = 1
  }
  next
}

# SECOND PASS: DEFINITIONS AND INSTANCES
# The top declares the size parameters that mtr_top passes. The netlist was synthesized at
# these values and ignores them.
{
  if ($1 == "module") {
    name = $2
    sub(/\(.*/, "", name)
    if (name == top) {
      in_header = 1
      found_top = 1
    } else {
      $0 = replace_first($0, name, renamed(name))
    }
  } else if ($1 in defined) {
    $0 = replace_first($0, $1, renamed($1))
  }
  print
  if (in_header && $0 ~ /\);[ \t]*$/) {
    count = split(params, pairs, " ")
    for (k = 1; k <= count; k++) {
      split(pairs[k], field, "=")
      print "  parameter " field[1] " = " field[2] ";"
    }
    in_header = 0
  }
}

END {
  if (!found_top) {
    print "netlist.awk: no module " top > "/dev/stderr"
    exit 1
  }
}
