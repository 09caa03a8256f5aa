# Line and branch coverage of rtl/ from a merged lcov file, and the cover points of a merged
# coverage data file, for each block, with the exclusions listed in the file named by -v waivers=.
# -v file_lists="block=list ..." gives each block's RTL, and -v plans="block=plan ..." the test
# plan whose cover point tables name the points that block must have.

function fail_waiver(message) {
  printf "%s: %s\n", waivers, message
  bad_waivers++
}

function fail_input(message) {
  printf "coverage: %s\n", message
  bad_inputs++
}

# Blocks in the order given, each with its RTL files
function read_file_lists(    count, pair, i, parts, entry, status) {
  count = split(file_lists, pair, " ")
  for (i = 1; i <= count; i++) {
    split(pair[i], parts, "=")
    if (!((parts[1]) in block_seen)) {
      block_seen[parts[1]] = 1
      blocks[++nblocks] = parts[1]
    }
    while ((status = (getline entry < parts[2])) > 0) {
      sub(/\/\/.*/, "", entry)
      gsub(/^[ \t]+|[ \t]+$/, "", entry)
      if (entry == "" || entry ~ /^[-+]/)
        continue
      in_block[parts[1] SUBSEP entry] = 1
    }
    if (status < 0)
      fail_input(parts[2] " cannot be read")
    close(parts[2])
  }
}

# The cover point tables of a test plan: the first column of every list-table whose first header
# cell is "Cover point" or "Cover points". A range such as ``c_x_1`` to ``c_x_8`` names each one.
function read_plan(block, plan,    status, entry, table, header, first_cell, cell, name, first, last, stem, n) {
  table = 0
  while ((status = (getline entry < plan)) > 0) {
    if (entry ~ /^\.\. list-table::/) {
      table = 1
      header = 1
      continue
    }
    if (entry ~ /^[^ \t]/) {
      table = 0
      continue
    }
    if (!table)
      continue

    # A first cell may go on over more lines, indented to its text
    if (entry ~ /^   \* - /) {
      first_cell = 1
    } else if (!(first_cell && entry ~ /^       [^ ]/)) {
      first_cell = 0
      continue
    }
    cell = entry
    sub(/^   \* - |^       /, "", cell)
    if (header) {
      header = 0
      table = (cell ~ /^Cover points?$/) ? 2 : 0
      continue
    }
    while (match(cell, /``c_[A-Za-z0-9_]+``( to ``c_[A-Za-z0-9_]+``)?/)) {
      name = substr(cell, RSTART + 2, RLENGTH - 4)
      cell = substr(cell, RSTART + RLENGTH)
      if (name ~ /`` to ``/) {
        first = name
        sub(/``.*/, "", first)
        last = name
        sub(/.*``/, "", last)
        stem = first
        sub(/[0-9]+$/, "", stem)
        if (substr(last, 1, length(stem)) != stem || first !~ /[0-9]$/ || last !~ /[0-9]$/) {
          fail_input(plan ": cannot read the range " first " to " last)
          continue
        }
        for (n = substr(first, length(stem) + 1) + 0; n <= substr(last, length(stem) + 1) + 0; n++)
          add_expected(stem n, block)
      } else {
        add_expected(name, block)
      }
    }
  }
  if (status < 0)
    fail_input(plan " cannot be read")
  close(plan)
}

function add_expected(name, block) {
  if (!(name in expected_block)) {
    expected[++nexpected] = name
    expected_block[name] = block
  }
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

  read_file_lists()
  if (nblocks == 0)
    fail_input("no block given (-v file_lists=)")
  count = split(plans, pair, " ")
  for (i = 1; i <= count; i++) {
    split(pair[i], parts, "=")
    if (!(parts[1] in block_seen))
      fail_input("test plan " parts[2] " names no known block " parts[1])
    read_plan(parts[1], parts[2])
  }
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

# Coverage data: user points, summed by name over instances and tests. A point belongs to the
# block whose testbench or checkers hold it.
!lcov && /^C '/ && index($0, "\001t\002user") {
  name = $0
  sub(/.*\001o\002/, "", name)
  sub(/\001.*/, "", name)
  source = $0
  sub(/.*\001f\002/, "", source)
  sub(/\001.*/, "", source)
  hits = $0
  sub(/.*' /, "", hits)
  if (!(name in cover_hits)) {
    covers[++ncovers] = name
    cover_hits[name] = 0
    cover_block[name] = (source ~ /(^|\/)(dv\/bf\/|dv\/checkers\/pst_bf_)/) ? "beamformer" : "tracker"
    if (name in expected_block)
      cover_block[name] = expected_block[name]
  }
  cover_hits[name] += hits
}

function percent(hit, all) {
  return all ? 100 * hit / all : 100
}

END {
  printf "%-32s %-10s %17s %17s %9s\n", "file", "block", "lines", "branches", "excluded"
  for (i = 1; i <= nfiles; i++) {
    f = files[i]
    owners = ""
    for (b = 1; b <= nblocks; b++) {
      if (!((blocks[b] SUBSEP f) in in_block))
        continue
      owners = owners (owners == "" ? "" : ",") blocks[b]
      block_files[blocks[b]]++
      block_lines[blocks[b]] += lines[f]
      block_lines_hit[blocks[b]] += lines_hit[f]
      block_branches[blocks[b]] += branches[f]
      block_branches_hit[blocks[b]] += branches_hit[f]
    }
    if (owners == "") {
      owners = "none"
      fail_input(f " is in no block's file list")
    }
    printf "%-32s %-10s %6d/%-5d %3.0f%% %6d/%-5d %3.0f%% %9d\n", f, owners, lines_hit[f], lines[f],
      percent(lines_hit[f], lines[f]), branches_hit[f], branches[f],
      percent(branches_hit[f], branches[f]), lines_waived[f] + branches_waived[f]
  }

  print ""
  printf "%-36s %-10s %12s\n", "cover point", "block", "hits"
  for (i = 1; i <= ncovers; i++) {
    name = covers[i]
    verdict = "hit"
    block_covers[cover_block[name]]++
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
      block_missed[cover_block[name]]++
    }
    printf "%-36s %-10s %12d %s\n", name, cover_block[name], cover_hits[name], verdict
  }
  for (i = 1; i <= nexpected; i++) {
    name = expected[i]
    if (name in cover_hits)
      continue
    printf "%-36s %-10s %12s MISSING from the testbench\n", name, expected_block[name], "-"
    absent++
    block_absent[expected_block[name]]++
  }

  print ""
  for (w = 1; w <= nwaivers; w++) {
    printf "excluded %s: %s\n", waived[w], waiver_reason[w]
    if (!used[w])
      fail_waiver("'" waived[w] "' matches no coverage point")
    else if (!waiver_missed[w])
      fail_waiver("'" waived[w] "' is covered, so its exclusion no longer holds")
  }

  print ""
  short = 0
  for (b = 1; b <= nblocks; b++) {
    name = blocks[b]
    line_share = percent(block_lines_hit[name], block_lines[name])
    branch_share = percent(block_branches_hit[name], block_branches[name])
    printf "coverage %s: lines %.1f%% (%d/%d), branches %.1f%% (%d/%d), target %d%%; " \
      "cover points %d, %d missed, %d missing\n", name, line_share, block_lines_hit[name],
      block_lines[name], branch_share, block_branches_hit[name], block_branches[name], min,
      block_covers[name], block_missed[name], block_absent[name]
    if (!block_files[name] || !block_covers[name] || line_share < min || branch_share < min)
      short++
  }

  if (nfiles == 0 || short || missed || absent || bad_waivers || bad_inputs)
    exit 1
}
