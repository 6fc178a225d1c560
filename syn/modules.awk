/^module / {
  name = $2
  sub(/\(.*/, "", name)
  file = dir "/" name ".v"
  cells = 0
}
name != "" {
  print > file
  if ($0 ~ /^  [^ ].*\($/) cells++
}
/^endmodule/ && name != "" {
  close(file)
  print name, cells
  name = ""
}
