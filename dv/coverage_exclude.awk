# ============================================================================
# coverage_exclude.awk : drop excluded functions from an lcov file
# ============================================================================
# usage: awk -f coverage_exclude.awk <exclusions> <lcov file> > <kept lcov>

# Line ranges of every listed function
FNR == NR {
  if ($0 ~ /^#/ || NF == 0) next
  split($0, field, "\t")
  file = field[1]
  name = field[2]
  first = 0
  last = 0
  line = 0
  while ((getline text < file) > 0) {
    line++
    words = split(text, word, /[^A-Za-z0-9_]+/)
    head = (word[1] == "") ? word[2] : word[1]
    if (!first && head == "function") {
      for (w = 1; w <= words; w++) if (word[w] == name) first = line
    } else if (first && !last && head == "endfunction") last = line
  }
  close(file)
  if (!first || !last) {
    printf "coverage: function %s not found in %s\n", name, file > "/dev/stderr"
    failed = 1
    next
  }
  ranges[file] = ranges[file] " " first ":" last
  next
}

/^SF:/ {
  path = substr($0, 4)
  current = ""
  for (file in ranges) if (path == file || substr(path, length(path) - length(file)) == "/" file) current = file
  print
  next
}

/^(DA|BRDA):/ && current != "" {
  record = $0
  sub(/^[A-Z]+:/, "", record)
  split(record, part, ",")
  count = split(ranges[current], span, " ")
  for (k = 1; k <= count; k++) {
    split(span[k], bound, ":")
    if (part[1] + 0 >= bound[1] + 0 && part[1] + 0 <= bound[2] + 0) {
      if ($0 ~ /^DA:/) lines++
      else branches++
      next
    }
  }
}

{ print }

END {
  printf "coverage: excluded %d lines and %d branches in listed functions\n", lines, branches > "/dev/stderr"
  if (failed) exit 1
}
