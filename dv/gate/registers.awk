# global registers with both an address and a reset value in the register header
function hex(value) {
  sub(/^0x/, "", value)
  sub(/u$/, "", value)
  return value
}

$1 == "#define" && $2 == "NRC_ID_VALUE" {
  id = hex($3)
}

$1 == "#define" && $2 ~ /^NRC_[A-Z0-9_]+_ADDR$/ && $3 ~ /^0x[0-9A-Fa-f]+u$/ {
  address[substr($2, 5, length($2) - 9)] = hex($3)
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
      print name, address[name], reset[name] | "sort"
    }
  }
}
