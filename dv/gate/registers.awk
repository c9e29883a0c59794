# global registers with both an address and a reset value in the register header, each with 1
# when its group is unmapped in nrc_rdc1 (a comment saying so opens the group, and the next
# comment or blank line ends it)
function hex(value) {
  sub(/^0x/, "", value)
  sub(/u$/, "", value)
  return value
}

$1 == "#define" && $2 == "NRC_ID_VALUE" {
  id = hex($3)
}

/^[[:space:]]*$/ || /^\/\*/ {
  unmapped_group = /unmapped in nrc_rdc1/
}

$1 == "#define" && $2 ~ /^NRC_[A-Z0-9_]+_ADDR$/ && $3 ~ /^0x[0-9A-Fa-f]+u$/ {
  name = substr($2, 5, length($2) - 9)
  address[name] = hex($3)
  unmapped[name] = unmapped_group ? 1 : 0
}

$1 == "#define" && $2 ~ /^NRC_[A-Z0-9_]+_RESET$/ && $3 ~ /^0x[0-9A-Fa-f]+u$/ {
  reset[substr($2, 5, length($2) - 10)] = hex($3)
}

END {
  if (id == "") {
    exit 1
  }
  print "ID_VALUE", id
  for (name in reset) {
    if (name in address) {
      print name, address[name], reset[name], unmapped[name] | "sort"
    }
  }
}
