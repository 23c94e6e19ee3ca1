# Coverage summary of the design

function problem(text) {
  problems[++problem_count] = text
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
function load_source(file,    text, count, status) {
  if (file in source_lines) return source_lines[file]
  count = 0
  while ((status = (getline text < file)) > 0) source_text[file, ++count] = text
  close(file)
  source_lines[file] = status < 0 ? -1 : count
  return source_lines[file]
}

# Exclusions
# A range of design lines ends in a comment with the number and a fragment in double quotes of
# its first line and, for a range, of its last line. A fragment that has left its line means the
# code has moved and the exclusion now hides other lines.
function check_exclusion(text,    where, file, range, bounds, ends, rest, number, fragment,
                         wanted, seen) {
  where = FILENAME ":" FNR
  file = text
  sub(/^coverage_off -file "[^"]*rtl\//, "rtl/", file)
  sub(/".*/, "", file)
  range = text
  sub(/.* -lines /, "", range)
  sub(/[ \t].*/, "", range)
  ends = split(range, bounds, "-")
  wanted[bounds[1]] = 1
  wanted[bounds[ends]] = 1
  if (load_source(file) < 0) {
    problem("stale exclusion " where ": " file " does not exist")
    return
  }
  match(text, /^coverage_off -file "[^"]*" -lines [0-9-]+/)
  rest = substr(text, RLENGTH + 1)
  if (!sub(/^[ \t]*\/\/[ \t]*/, "", rest)) {
    problem("exclusion " where " has no line fragment")
    return
  }
  while (rest != "") {
    if (!match(rest, /^[0-9]+ "[^"]+"[ \t]*/)) {
      problem("exclusion " where ": cannot read the fragments from \"" rest "\"")
      return
    }
    number = substr(rest, 1, RLENGTH)
    rest = substr(rest, RLENGTH + 1)
    fragment = number
    sub(/^[0-9]+ "/, "", fragment)
    sub(/"[ \t]*$/, "", fragment)
    sub(/ .*/, "", number)
    if (!(number in wanted)) {
      problem("exclusion " where ": line " number " does not end lines " range)
      continue
    }
    seen[number] = 1
    if (index(source_text[file, number], fragment) == 0) {
      problem(sprintf("stale exclusion %s: %s line %s should hold \"%s\" but reads \"%s\"", where,
                      file, number, fragment, trimmed(source_text[file, number])))
    }
  }
  for (number in wanted) {
    if (!(number in seen)) problem("exclusion " where " has no fragment of line " number)
  }
  exclusions++
}

FILENAME == exclusion_file {
  if ($0 ~ /^[ \t]*(\/\/.*)?$/ || $0 ~ /^`verilator_config[ \t]*$/) next
  if ($0 ~ /^coverage_off -file "[^"]*rtl\/[^"]*" -lines [0-9]+(-[0-9]+)?[ \t]/) check_exclusion($0)
  else if ($0 !~ /^coverage_off -file "[^"]*"[ \t]*$/) problem("unparsed line " FILENAME ":" FNR)
  next
}

# Per-file figures of lcov --list
# lcov prints each rate to 0.1%, so the hit count is taken back from the rate and the number of
# points. That count is exact below 1,000 points, and a larger file fails.
function figure(text, kind, file,    parts, rate, total) {
  text = trimmed(text)
  if (text ~ /^-[ \t]+0$/) return "0 0"
  if (split(text, parts, /[ \t]+/) != 2 || parts[1] !~ /^[0-9.]+%$/ || parts[2] !~ /^[0-9]+$/) {
    problem("unparsed " kind " figure \"" text "\" of " file " in " FILENAME)
    return "0 0"
  }
  rate = substr(parts[1], 1, length(parts[1]) - 1) + 0
  total = parts[2] + 0
  if (total >= 1000) problem(file " has " total " " kind ", too many to count from a rate")
  return int(rate * total / 100 + 0.5) " " total
}

FILENAME == list_file {
  if ($0 ~ /^ *\|Lines/ || $0 ~ /^Filename/ || $0 ~ /^=+$/ || $0 ~ /^ *Total:\|/) next
  if ($0 ~ /^Message summary:/ || $0 ~ /^  no messages were reported/) next
  if (split($0, cells, "|") != 4) {
    problem("unparsed line " FNR " of " FILENAME ": " $0)
    next
  }
  file = trimmed(cells[1])
  split(figure(cells[2], "lines", file), counts, " ")
  lines_hit[file] = counts[1]
  lines_total[file] = counts[2]
  split(figure(cells[4], "branches", file), counts, " ")
  branches_hit[file] = counts[1]
  branches_total[file] = counts[2]
  next
}

# Totals of lcov --summary
FILENAME == total_file {
  if ($0 ~ /^ +lines\.+: /) total_lines = $0
  else if ($0 ~ /^ +branches\.+: /) total_branches = $0
  next
}

# Points left unhit, one a line with its reason
FILENAME == unhit_file {
  if ($0 ~ /^[ \t]*(#.*)?$/) next
  if (NF < 2) problem(FILENAME ":" FNR ": " $1 " has no reason")
  if ($1 in listed) problem(FILENAME ":" FNR ": " $1 " is listed twice")
  listed[$1] = FILENAME ":" FNR
  reason[$1] = $0
  sub(/^[ \t]*[^ \t]+[ \t]+/, "", reason[$1])
  next
}

# Cover properties and covergroup bins of the merged data
function field(key, name,    count, parts, index_, pair) {
  count = split(key, parts, "\001")
  for (index_ = 1; index_ <= count; index_++) {
    split(parts[index_], pair, "\002")
    if (pair[1] == name) return pair[2]
  }
  return ""
}

/^C '/ {
  key = substr($0, 4)
  count = substr(key, index(key, "' ") + 2) + 0
  key = substr(key, 1, index(key, "' ") - 1)
  kind = field(key, "t")
  if (kind == "covergroup" && field(key, "bin_type") == "") {
    name = field(key, "h")
    sub(/^__vlAnonCG_/, "", name)
    bins[name] += count
  } else if (kind == "user" && field(key, "f") ~ /^rtl\//) {
    covers[module_of(field(key, "f")) "." field(key, "o")] += count
  }
  next
}

!/^#/ {
  problem("unparsed data line " FNR " of " FILENAME)
}

# Cover properties that the design declares, and covergroups that the testbenches declare
function declared(    count, files, f, file, number, text, name) {
  count = split(sources " " benches, files, " ")
  for (f = 1; f <= count; f++) {
    file = files[f]
    if (load_source(file) < 0) {
      problem(file " cannot be read")
      continue
    }
    for (number = 1; number <= source_lines[file]; number++) {
      text = source_text[file, number]
      sub(/\/\/.*/, "", text)
      if (text ~ /^[ \t]*`define/) continue
      if (match(text, /`BHR_COVER\([ \t]*[A-Za-z_][A-Za-z0-9_]*/) ||
          match(text, /[A-Za-z_][A-Za-z0-9_]*[ \t]*:[ \t]*cover[ \t]+property/)) {
        name = substr(text, RSTART, RLENGTH)
        sub(/^`BHR_COVER\([ \t]*/, "", name)
        sub(/[ \t]*:.*/, "", name)
        declared_cover[module_of(file) "." name] = file ":" number
      } else if (match(text, /(^|[ \t])covergroup[ \t]+[A-Za-z_][A-Za-z0-9_]*/)) {
        name = substr(text, RSTART, RLENGTH)
        sub(/.*covergroup[ \t]+/, "", name)
        declared_group[name] = file ":" number
      }
    }
  }
}

# A point that was hit, or one listed with its reason
function judge(kind, name, count) {
  if (count > 0) {
    if (name in listed) notes[name] = kind " " name " is listed as never hit but was hit"
    return 1
  }
  if (!(name in listed)) problem(kind " " name " was never hit")
  else unhit[++listed_misses] = "  " name ": " reason[name]
  return 0
}

END {
  if (mode == "exclusions") {
    for (p = 1; p <= problem_count; p++) print problems[p]
    printf "coverage exclusions: %d ranges of design lines, %d problems\n", exclusions,
      problem_count
    exit (problem_count > 0)
  }

  # Lines and branches of each design file
  printf "%-28s %17s %17s\n", "Design file", "lines", "branches"
  files = split(sources, names, " ")
  for (f = 1; f <= files; f++) {
    file = names[f]
    if (!(file in lines_total)) {
      if (index(" " pointless " ", " " file " ")) printf "%-28s %17s\n", file, "no points"
      else problem(file " is not in the coverage data")
      continue
    }
    low = ""
    if (100 * lines_hit[file] < limit * lines_total[file] ||
        100 * branches_hit[file] < limit * branches_total[file]) {
      low = "  below " limit "%"
      problem(file " is below " limit "% of its lines or branches")
    }
    printf "%-28s %5d/%-5d %5.1f%% %5d/%-5d %5s%s\n", file, lines_hit[file], lines_total[file],
      lines_total[file] ? 100 * lines_hit[file] / lines_total[file] : 100, branches_hit[file],
      branches_total[file], branches_total[file] ? sprintf("%.1f%%", 100 * branches_hit[file] / \
      branches_total[file]) : "-", low
  }
  for (file in lines_total) {
    if (index(" " sources " ", " " file " ") == 0) {
      problem(file " has figures but is not a design file")
    }
  }
  if (total_lines == "" || total_branches == "") problem("no totals in " total_file)
  print ""
  print "lcov totals:"
  print total_lines
  print total_branches
  print exclusions + 0 " excluded ranges of design lines"

  # Cover properties
  declared()
  for (name in declared_cover) {
    if (!(name in covers)) {
      problem("cover property " name " (" declared_cover[name] ") is not in the data")
    }
  }
  for (name in declared_group) {
    found = 0
    for (bin in bins) if (index(bin, name ".") == 1) found = 1
    if (!found) problem("covergroup " name " (" declared_group[name] ") has no bin in the data")
  }
  for (name in covers) {
    covers_total++
    covers_hit += judge("cover property", name, covers[name])
  }
  for (name in bins) {
    bins_total++
    bins_hit += judge("covergroup bin", name, bins[name])
  }
  for (name in listed) {
    if (!(name in covers) && !(name in bins)) {
      problem(name " is listed (" listed[name] ") but not in the data")
    }
  }
  print ""
  printf "Cover properties of the design: %d of %d hit\n", covers_hit, covers_total
  printf "Covergroup bins of the testbenches: %d of %d hit\n", bins_hit, bins_total
  printf "Points never hit and listed with a reason: %d\n", listed_misses
  for (u = 1; u <= listed_misses; u++) print unhit[u]
  for (name in notes) print "note: " notes[name] | "sort"
  close("sort")

  print ""
  if (problem_count) {
    for (p = 1; p <= problem_count; p++) print "FAIL " problems[p] | "sort"
    close("sort")
    printf "coverage summary: %d problems\n", problem_count
    exit 1
  }
  printf "coverage summary: every design file at %d%% or more of its lines and branches, every " \
    "cover point hit or listed with its reason\n", limit
}
