# Coverage summary of the design, read from merged coverage data
#
# Variables: exclusion_file, unhit_file (points left unhit, with reasons), limit (lowest
# percentage per file), sources (design files), benches (testbench files that declare
# covergroups). The files read are the exclusion file, the unhit list and the merged data. With
# mode=exclusions only the exclusion file is read and checked.

function field(key, name,    count, parts, index_, pair) {
  count = split(key, parts, "\001")
  for (index_ = 1; index_ <= count; index_++) {
    split(parts[index_], pair, "\002")
    if (pair[1] == name) return pair[2]
  }
  return ""
}
function percent(hit, total) {
  return total ? sprintf("%5.1f%%", 100 * hit / total) : "     -"
}
function problem(text) {
  problems[++problem_count] = text
}

# Read a source file into source_text, once
function load_source(file,    text, line_no, status) {
  if (file in source_lines) return source_lines[file]
  line_no = 0
  while ((status = (getline text < file)) > 0) source_text[file, ++line_no] = text
  close(file)
  source_lines[file] = status < 0 ? -1 : line_no
  return source_lines[file]
}
function trimmed(text) {
  gsub(/^[ \t]+|[ \t]+$/, "", text)
  return text
}
function module_of(file) {
  sub(/.*\//, "", file)
  sub(/\.s?v$/, "", file)
  return file
}

# Lines that hold a fragment, for the message of a stale exclusion
function fragment_lines(file, fragment,    line_no, found, count) {
  found = ""
  count = 0
  for (line_no = 1; line_no <= source_lines[file]; line_no++) {
    if (index(source_text[file, line_no], fragment) == 0) continue
    if (++count > 4) return found ", ..."
    found = found (found == "" ? "" : ", ") line_no
  }
  return found == "" ? "no line" : "line " found
}

# Exclusions
# An exclusion of design lines carries, after "//", the number and a fragment in double quotes of
# its first line and, for a range, of its last line. A fragment that is no longer on its line
# means the code has moved and the exclusion hides other lines.
function check_exclusion(text,    directive, rest, file, range, bounds, ends, wanted, seen,
                         number, fragment, source, where) {
  where = FILENAME ":" FNR
  match(text, /^coverage_off -file "[^"]*rtl\/[^"]*" -lines [0-9]+(-[0-9]+)?/)
  directive = substr(text, 1, RLENGTH)
  rest = substr(text, RLENGTH + 1)
  file = directive
  sub(/^coverage_off -file "[^"]*rtl\//, "rtl/", file)
  sub(/".*/, "", file)
  range = directive
  sub(/.* -lines /, "", range)
  ends = split(range, bounds, "-")
  wanted[bounds[1]] = 1
  if (ends == 2) wanted[bounds[2]] = 1

  if (load_source(file) < 0) {
    problem(sprintf("stale exclusion %s: %s does not exist", where, file))
    return
  }
  if (bounds[ends] + 0 > source_lines[file] || bounds[1] + 0 > bounds[ends] + 0) {
    problem(sprintf("stale exclusion %s: lines %s are not in %s (%d lines)", where, range, file,
                    source_lines[file]))
    return
  }
  if (!sub(/^[ \t]*\/\/[ \t]*/, "", rest)) {
    problem(sprintf("exclusion %s (%s lines %s) has no line fragment", where, file, range))
    return
  }
  while (rest != "") {
    if (!match(rest, /^[0-9]+ "[^"]*"[ \t]*/)) {
      problem(sprintf("exclusion %s: cannot read the fragments from \"%s\"", where, rest))
      return
    }
    number = substr(rest, 1, RLENGTH)
    rest = substr(rest, RLENGTH + 1)
    fragment = number
    sub(/^[0-9]+ "/, "", fragment)
    sub(/"[ \t]*$/, "", fragment)
    sub(/ .*/, "", number)
    if (!(number in wanted)) {
      problem(sprintf("exclusion %s: fragment of line %s, which does not end lines %s", where,
                      number, range))
      continue
    }
    seen[number] = 1
    source = source_text[file, number]
    if (fragment == "" || index(source, fragment) == 0) {
      problem(sprintf("stale exclusion %s: %s line %s should hold \"%s\" but reads \"%s\" (the " \
                      "fragment is on %s)", where, file, number, fragment, trimmed(source),
                      fragment_lines(file, fragment)))
    }
  }
  for (number in wanted) {
    if (!(number in seen)) {
      problem(sprintf("exclusion %s (%s lines %s) has no fragment of line %s", where, file,
                      range, number))
    }
  }
  excluded[++exclusions] = sprintf("  %s:%s  %s", file, range, trimmed(source_text[file,
                                   bounds[1]]))
}

FILENAME == exclusion_file {
  if ($0 ~ /^[ \t]*(\/\/.*)?$/ || $0 ~ /^`verilator_config[ \t]*$/) next
  if ($0 ~ /^coverage_off -file "[^"]*rtl\/[^"]*" -lines /) check_exclusion($0)
  else if ($0 !~ /^coverage_off -file "[^"]*"[ \t]*$/) problem("unparsed line " FILENAME ":" FNR)
  next
}

# Points left unhit, one a line with its reason
FILENAME == unhit_file {
  if ($0 ~ /^[ \t]*(#.*)?$/) next
  if (NF < 2) {
    problem(sprintf("%s:%d: %s has no reason", FILENAME, FNR, $1))
    next
  }
  if ($1 in listed) problem(sprintf("%s:%d: %s is listed twice", FILENAME, FNR, $1))
  listed[$1] = FILENAME ":" FNR
  reason = $0
  sub(/^[ \t]*[^ \t]+[ \t]+/, "", reason)
  listed_reason[$1] = reason
  next
}

# Merged data
/^C '/ {
  key = substr($0, 4)
  count = substr(key, index(key, "' ") + 2) + 0
  key = substr(key, 1, index(key, "' ") - 1)
  file = field(key, "f")
  kind = field(key, "t")
  if (kind == "covergroup") {
    if (field(key, "bin_type") != "") next
    bin = field(key, "h")
    sub(/^__vlAnonCG_/, "", bin)
    bins[bin] += count
    next
  }
  if (file !~ /^rtl\//) next
  if (kind == "user") {
    name = module_of(file) "." field(key, "o")
    covers[name] += count
    cover_line[name, field(key, "l")] = 1
    next
  }
  id = file SUBSEP field(key, "l") SUBSEP field(key, "n") SUBSEP field(key, "o")
  hits[id] += count
  point_file[id] = file
  point_kind[id] = field(key, "o")
  point_span[id] = field(key, "S")
  points++
  next
}

!/^#/ { problem("unparsed data line " FNR " of " FILENAME) }

# Cover properties that the design declares
function declared_covers(    count, f, file, line_no, text, name) {
  count = split(sources, files, " ")
  for (f = 1; f <= count; f++) {
    file = files[f]
    if (load_source(file) < 0) {
      problem("design file " file " cannot be read")
      continue
    }
    for (line_no = 1; line_no <= source_lines[file]; line_no++) {
      text = source_text[file, line_no]
      if (text ~ /^[ \t]*`define/) continue
      name = ""
      if (match(text, /`BHR_COVER\([ \t]*[A-Za-z_][A-Za-z0-9_]*/)) {
        name = substr(text, RSTART, RLENGTH)
        sub(/.*\([ \t]*/, "", name)
      } else if (match(text, /[A-Za-z_][A-Za-z0-9_]*[ \t]*:[ \t]*cover[ \t]+property/)) {
        name = substr(text, RSTART, RLENGTH)
        sub(/[ \t]*:.*/, "", name)
      }
      if (name != "") expected_cover[module_of(file) "." name] = file ":" line_no
    }
  }
}

# Covergroups, coverpoints, crosses and named bins that the testbenches declare
function declared_bins(    count, f, file, line_no, text, group, point, name, rest) {
  count = split(benches, files, " ")
  for (f = 1; f <= count; f++) {
    file = files[f]
    if (load_source(file) < 0) {
      problem("testbench file " file " cannot be read")
      continue
    }
    group = ""
    for (line_no = 1; line_no <= source_lines[file]; line_no++) {
      text = source_text[file, line_no]
      sub(/\/\/.*/, "", text)
      if (match(text, /(^|[ \t])covergroup[ \t]+[A-Za-z_][A-Za-z0-9_]*/)) {
        group = substr(text, RSTART, RLENGTH)
        sub(/.*covergroup[ \t]+/, "", group)
        expected_bin[group] = file ":" line_no
        point = ""
        continue
      }
      if (group == "") continue
      if (text ~ /(^|[ \t])endgroup/) {
        group = ""
        continue
      }
      rest = text
      while (rest != "") {
        if (match(rest, /[A-Za-z_][A-Za-z0-9_]*[ \t]*:[ \t]*(coverpoint|cross)[ \t]/)) {
          name = substr(rest, RSTART, RLENGTH)
          sub(/[ \t]*:.*/, "", name)
          point = group "." name
          expected_bin[point] = file ":" line_no
          rest = substr(rest, RSTART + RLENGTH)
        } else if (match(rest, /(^|[^A-Za-z0-9_])bins[ \t]+[A-Za-z_][A-Za-z0-9_]*/)) {
          name = substr(rest, RSTART, RLENGTH)
          sub(/.*bins[ \t]+/, "", name)
          if (point == "") problem("bins " name " outside a coverpoint at " file ":" line_no)
          else expected_bin[point "." name] = file ":" line_no
          rest = substr(rest, RSTART + RLENGTH)
        } else {
          if (rest ~ /(^|[^A-Za-z0-9_])(coverpoint|cross)[ \t]/) {
            problem("coverpoint or cross without a label at " file ":" line_no)
          }
          rest = ""
        }
      }
    }
  }
}

# Whether a bin name or a prefix of names (group, group.point, group.point.bin) is in the data
function in_bins(name,    bin) {
  if (name in bins) return 1
  for (bin in bins) {
    if (index(bin, name ".") == 1 || index(bin, name "[") == 1) return 1
  }
  return 0
}

# Judge a point against the list of points left unhit
function judge(kind, name, count) {
  if (count > 0) {
    # A listed point that a changed seed or stimulus reaches is reported, not failed
    if (name in listed) {
      listed_hits[name] = sprintf("%s %s is listed as never hit (%s) but was hit %d times", kind,
                                  name, listed[name], count)
    }
    return 1
  }
  if (name in listed) {
    listed_misses++
    return 0
  }
  problem(sprintf("%s %s was never hit", kind, name))
  return 0
}

END {
  if (mode == "exclusions") {
    for (p = 1; p <= problem_count; p++) print problems[p]
    if (problem_count) {
      printf "coverage exclusions: %d problems in %d exclusions\n", problem_count, exclusions
      exit 1
    }
    printf "coverage exclusions: %d exclusions of design lines, every fragment on its line\n",
      exclusions
    exit 0
  }
  if (points == 0) problem("no design points in the data")

  # Lines and branches
  for (id in hits) {
    file = point_file[id]
    if (point_kind[id] != "block") {
      arms[file]++
      if (hits[id] > 0) arms_hit[file]++
    }
    ranges = split(point_span[id], range, ",")
    for (r = 1; r <= ranges; r++) {
      if (split(range[r], bounds, "-") == 1) bounds[2] = bounds[1]
      for (line = bounds[1] + 0; line <= bounds[2] + 0; line++) {
        line_seen[file, line] = 1
        if (hits[id] > 0) line_hit[file, line] = 1
      }
    }
  }
  for (key in line_seen) {
    split(key, part, SUBSEP)
    lines_total[part[1]]++
    if (key in line_hit) lines_covered[part[1]]++
  }

  printf "%-28s %15s %15s\n", "Design file", "lines", "branches"
  low_files = 0
  count = split(sources, files, " ")
  for (f = 1; f <= count; f++) {
    file = files[f]
    if (!(file in lines_total) && !(file in arms)) {
      printf "%-28s %31s\n", file, "no points"
      continue
    }
    low = ""
    if (lines_total[file] && 100 * lines_covered[file] < limit * lines_total[file]) low = " below " limit "%"
    if (arms[file] && 100 * arms_hit[file] < limit * arms[file]) low = " below " limit "%"
    if (low != "") problem(sprintf("%s is below %d%% of its lines or branches", file, limit))
    printf "%-28s %4d/%-4d %s %4d/%-4d %s%s\n", file, lines_covered[file], lines_total[file],
      percent(lines_covered[file], lines_total[file]), arms_hit[file], arms[file],
      percent(arms_hit[file], arms[file]), low
    all_lines += lines_total[file]
    all_lines_hit += lines_covered[file]
    all_arms += arms[file]
    all_arms_hit += arms_hit[file]
  }
  printf "%-28s %4d/%-4d %s %4d/%-4d %s\n", "total", all_lines_hit, all_lines,
    percent(all_lines_hit, all_lines), all_arms_hit, all_arms, percent(all_arms_hit, all_arms)

  print ""
  print "Excluded from the figures (" exclusions " ranges):"
  for (e = 1; e <= exclusions; e++) print excluded[e]

  # Cover properties
  declared_covers()
  for (name in expected_cover) {
    if (!(name in covers)) {
      problem(sprintf("cover property %s (%s) is not in the coverage data", name,
                      expected_cover[name]))
    }
  }
  for (key in cover_line) {
    split(key, part, SUBSEP)
    if (part[1] in cover_seen_at && cover_seen_at[part[1]] != part[2]) {
      problem("cover property " part[1] " is declared on two lines")
    }
    cover_seen_at[part[1]] = part[2]
  }
  covers_total = 0
  covers_hit = 0
  for (name in covers) {
    covers_total++
    covers_hit += judge("cover property", name, covers[name])
  }

  # Covergroup bins
  declared_bins()
  for (name in expected_bin) {
    if (!in_bins(name)) {
      problem(sprintf("covergroup point %s (%s) has no bin in the coverage data", name,
                      expected_bin[name]))
    }
  }
  bins_total = 0
  bins_hit = 0
  for (name in bins) {
    group = name
    sub(/\..*/, "", group)
    group_bins[group]++
    bins_total++
    if (judge("covergroup bin", name, bins[name])) {
      group_hit[group]++
      bins_hit++
    }
  }

  # Listed points that the data no longer holds
  for (name in listed) {
    if (!(name in covers) && !(name in bins)) {
      problem(sprintf("%s is listed as never hit (%s) but is not in the coverage data", name,
                      listed[name]))
    }
  }

  print ""
  printf "Cover properties of the design: %d of %d hit\n", covers_hit, covers_total
  for (name in covers) {
    if (covers[name] == 0) print "  never hit: " name | "sort"
  }
  close("sort")
  print ""
  printf "Covergroup bins of the testbenches: %d of %d hit\n", bins_hit, bins_total
  for (group in group_bins) {
    printf "  %-20s %4d of %4d bins hit\n", group, group_hit[group], group_bins[group] | "sort"
  }
  close("sort")
  for (name in bins) {
    if (bins[name] == 0) print "  never hit: " name | "sort"
  }
  close("sort")
  for (name in listed_hits) print "note: " listed_hits[name] | "sort"
  close("sort")
  print ""
  printf "Points never hit and listed with a reason: %d\n", listed_misses
  for (name in listed) {
    if ((name in covers && covers[name] == 0) || (name in bins && bins[name] == 0)) {
      print "  " name ": " listed_reason[name] | "sort"
    }
  }
  close("sort")

  print ""
  if (problem_count) {
    for (p = 1; p <= problem_count; p++) print "FAIL " problems[p] | "sort"
    close("sort")
    printf "coverage summary: %d problems\n", problem_count
    exit 1
  }
  printf "coverage summary: every file at %d%% or more of its lines and branches, and every " \
    "cover point hit or listed with its reason\n", limit
}

