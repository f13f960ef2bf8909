# Drops the parameter list of every parameterized instance in a Yosys netlist,
# which only black boxes carry, so that OpenSTA can read it.
/^ *[^ ]+ #\($/ {
  type = $1
  skip = 1
  next
}
skip && /^ *\) / {
  sub(/^ *\) /, "  " type " ")
  skip = 0
}
!skip
