# Line and branch coverage of the design, read from merged coverage data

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
function source_line(file, number,    text, line_no) {
  line_no = 0
  text = ""
  while ((getline text < file) > 0) if (++line_no == number) break
  close(file)
  gsub(/^[ \t]+/, "", text)
  return text
}

# Exclusions, echoed with the source text they hide
FILENAME ~ /\.vlt$/ {
  if ($0 ~ /^coverage_off -file "[^"]*rtl\/[^"]*" -lines /) {
    file = $0
    sub(/^coverage_off -file "[^"]*rtl\//, "rtl/", file)
    sub(/".*/, "", file)
    lines = $0
    sub(/.* -lines /, "", lines)
    split(lines, bounds, "-")
    excluded[++exclusions] = sprintf("  %s:%s  %s", file, lines, source_line(file, bounds[1]))
  }
  next
}

/^C '/ {
  key = substr($0, 4)
  count = substr(key, index(key, "' ") + 2) + 0
  key = substr(key, 1, index(key, "' ") - 1)
  file = field(key, "f")
  kind = field(key, "t")
  if (kind == "covergroup") {
    bin = field(key, "h")
    sub(/^__vlAnonCG_/, "", bin)
    bins[bin] += count
    next
  }
  if (file !~ /^rtl\//) next
  if (kind == "user") {
    covers[file ": " field(key, "o")] += count
    next
  }
  id = file SUBSEP field(key, "l") SUBSEP field(key, "n") SUBSEP field(key, "o")
  hits[id] += count
  point_file[id] = file
  point_kind[id] = field(key, "o")
  point_span[id] = field(key, "S")
  points++
}

END {
  if (points == 0) {
    print "coverage summary: no design points in the data"
    exit 1
  }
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
  failed = 0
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
    if (low != "") failed++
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

  print ""
  total = 0
  hit = 0
  missed = ""
  for (name in covers) {
    total++
    if (covers[name] > 0) hit++
    else missed = missed "\n  never hit: " name
  }
  printf "Cover properties of the design: %d of %d hit%s\n", hit, total, missed
  print ""

  print "Covergroup bins of the testbenches:"
  for (name in bins) {
    group = name
    sub(/\..*/, "", group)
    group_bins[group]++
    if (bins[name] > 0) group_hit[group]++
  }
  for (group in group_bins) {
    printf "  %-20s %4d of %4d bins hit\n", group, group_hit[group], group_bins[group] | "sort"
  }
  close("sort")
  for (name in bins) if (bins[name] == 0) print "  never hit: " name | "sort"
  close("sort")

  print ""
  if (failed) {
    printf "coverage summary: %d files below %d%% of lines or branches\n", failed, limit
    exit 1
  }
  printf "coverage summary: every file with points at %d%% or more of lines and branches\n", limit
}
