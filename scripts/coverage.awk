# Line and branch coverage of rtl/ from a merged lcov file, and the cover points of a merged
# coverage data file, with the exclusions listed in the file named by -v waivers=

function fail_waiver(message) {
  printf "%s: %s\n", waivers, message
  bad_waivers++
}

BEGIN {
  while ((status = (getline entry < waivers)) > 0) {
    waiver_line++
    if (entry ~ /^[ \t]*(#|$)/)
      continue
    count = split(entry, field, " ")
    reason = entry
    sub(/^[ \t]*[^ \t]+[ \t]+[^ \t]+[ \t]*/, "", reason)
    if (count < 3 || reason == "") {
      fail_waiver("line " waiver_line " needs a file, a line or cover point, and a reason")
      continue
    }
    waived[++nwaivers] = field[1] " " field[2]
    waiver_reason[nwaivers] = reason
    if (field[2] ~ /^[0-9]+(-[0-9]+)?$/) {
      split(field[2], range, "-")
      last = (2 in range) ? range[2] : range[1]
      for (line = range[1]; line <= last; line++)
        waived_at[field[1] SUBSEP line] = nwaivers
    } else {
      waived_cover[field[2]] = nwaivers
    }
  }
  if (status < 0)
    fail_waiver("cannot be read")
}

# lcov: line and branch points of each file
FNR == 1 {
  lcov = (FILENAME ~ /\.info$/)
}

lcov && /^SF:/ {
  file = substr($0, 4)
  rtl = (file ~ /(^|\/)rtl\//)
  if (rtl && !(file in lines)) {
    files[++nfiles] = file
    lines[file] = 0
  }
}

# An excluded line takes every point on it out of both counts
function excluded(point_line, hit,    w) {
  if (!((file SUBSEP point_line) in waived_at))
    return 0
  w = waived_at[file SUBSEP point_line]
  used[w] = 1
  if (!hit)
    waiver_missed[w]++
  return 1
}

# Lines by number, a line counted once
lcov && rtl && /^DA:/ {
  split(substr($0, 4), field, ",")
  if (excluded(field[1], field[2] > 0)) {
    lines_waived[file]++
    next
  }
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

# Branches are the if, else, case and conditional points; a block point is a line
lcov && rtl && /^BRDA:/ {
  split(substr($0, 6), field, ",")
  if (field[3] == "block")
    next
  if (excluded(field[1], field[4] > 0)) {
    branches_waived[file]++
    next
  }
  branches[file]++
  if (field[4] > 0)
    branches_hit[file]++
}

# Coverage data: user points, summed by name over instances and tests
!lcov && /^C '/ && index($0, "\001t\002user") {
  name = $0
  sub(/.*\001o\002/, "", name)
  sub(/\001.*/, "", name)
  hits = $0
  sub(/.*' /, "", hits)
  if (!(name in cover_hits)) {
    covers[++ncovers] = name
    cover_hits[name] = 0
  }
  cover_hits[name] += hits
}

function percent(hit, all) {
  return all ? 100 * hit / all : 100
}

END {
  printf "%-32s %17s %17s %9s\n", "file", "lines", "branches", "excluded"
  for (i = 1; i <= nfiles; i++) {
    f = files[i]
    printf "%-32s %6d/%-5d %3.0f%% %6d/%-5d %3.0f%% %9d\n", f, lines_hit[f], lines[f],
      percent(lines_hit[f], lines[f]), branches_hit[f], branches[f],
      percent(branches_hit[f], branches[f]), lines_waived[f] + branches_waived[f]
    total_lines += lines[f]
    total_lines_hit += lines_hit[f]
    total_branches += branches[f]
    total_branches_hit += branches_hit[f]
  }
  line_share = percent(total_lines_hit, total_lines)
  branch_share = percent(total_branches_hit, total_branches)
  printf "coverage: lines %.1f%% (%d/%d), branches %.1f%% (%d/%d), target %d%%\n", line_share,
    total_lines_hit, total_lines, branch_share, total_branches_hit, total_branches, min

  print ""
  printf "%-36s %12s\n", "cover point", "hits"
  for (i = 1; i <= ncovers; i++) {
    name = covers[i]
    verdict = "hit"
    if (name in waived_cover) {
      w = waived_cover[name]
      used[w] = 1
      if (cover_hits[name] == 0) {
        waiver_missed[w]++
        verdict = "excluded"
      }
    } else if (cover_hits[name] == 0) {
      verdict = "MISSED"
      missed++
    }
    printf "%-36s %12d %s\n", name, cover_hits[name], verdict
  }
  printf "cover points: %d, %d missed\n", ncovers, missed

  print ""
  for (w = 1; w <= nwaivers; w++) {
    printf "excluded %s: %s\n", waived[w], waiver_reason[w]
    if (!used[w])
      fail_waiver("'" waived[w] "' matches no coverage point")
    else if (!waiver_missed[w])
      fail_waiver("'" waived[w] "' is covered, so its exclusion no longer holds")
  }

  if (nfiles == 0 || ncovers == 0 || line_share < min || branch_share < min || missed || bad_waivers)
    exit 1
}
