# Tasks of each .sby file as folder/name/task, and !folder/name for a file that names none

FNR == 1 {
  id = FILENAME
  sub(/^formal\//, "", id)
  sub(/\.sby$/, "", id)
  order[++count] = id
  section = ""
}

/^\[/ {
  section = $0
  next
}

section == "[tasks]" {
  line = $0
  sub(/#.*/, "", line)
  sub(/:.*/, "", line)
  words = split(line, name)
  for (i = 1; i <= words; i++) {
    print id "/" name[i]
    named[id] = 1
  }
}

END {
  for (i = 1; i <= count; i++)
    if (!(order[i] in named))
      print "!" order[i]
}
