/^=== design hierarchy ===$/ { module = ""; next }
/^=== .* ===$/ { module = $2; own[module] = 0; next }
module != "" && $NF == "cells" && !(module in counted) { own[module] = $1; counted[module] = 1; next }
module != "" && NF == 3 && $2 == "-" { child[module, ++children[module]] = $3; count[module, children[module]] = $1 }
function total(name,   sum, i) {
  if (name in done) return done[name]
  sum = own[name]
  for (i = 1; i <= children[name]; i++) sum += count[name, i] * total(child[name, i])
  done[name] = sum
  return sum
}
END { if (top in own) printf "%d\n", total(top); else exit 1 }
