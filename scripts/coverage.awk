# Line and branch coverage of rtl/ from a merged lcov file

/^SF:/ {
  file = substr($0, 4)
  rtl = (file ~ /(^|\/)rtl\//)
  if (rtl && !(file in lines)) {
    files[++nfiles] = file
    lines[file] = 0
  }
}

# Lines by number, a line counted once
rtl && /^DA:/ {
  split(substr($0, 4), field, ",")
  key = file SUBSEP field[1]
  if (!(key in seen)) {
    seen[key] = 0
    lines[file]++
  }
  if (field[2] > 0 && !seen[key]) {
    seen[key] = 1
    lines_hit[file]++
  }
}

# Branches are the if, else and case points; a block point is a line
rtl && /^BRDA:/ {
  split(substr($0, 6), field, ",")
  if (field[3] != "block") {
    branches[file]++
    if (field[4] > 0)
      branches_hit[file]++
  }
}

function percent(hit, all) {
  return all ? 100 * hit / all : 100
}

END {
  printf "%-32s %17s %17s\n", "file", "lines", "branches"
  for (i = 1; i <= nfiles; i++) {
    f = files[i]
    printf "%-32s %6d/%-5d %3.0f%% %6d/%-5d %3.0f%%\n", f, lines_hit[f], lines[f],
      percent(lines_hit[f], lines[f]), branches_hit[f], branches[f],
      percent(branches_hit[f], branches[f])
    total_lines += lines[f]
    total_lines_hit += lines_hit[f]
    total_branches += branches[f]
    total_branches_hit += branches_hit[f]
  }
  line_share = percent(total_lines_hit, total_lines)
  branch_share = percent(total_branches_hit, total_branches)
  printf "coverage: lines %.1f%%, branches %.1f%% (target %d%%)\n", line_share, branch_share, min
  if (nfiles == 0 || line_share < min || branch_share < min)
    exit 1
}
