# OLD to NEW on the line nearest to target that holds OLD. Runs of blanks
# count as one, so a line that the formatter aligned again still matches.
function squeeze(line) {
  gsub(/[ \t]+/, " ", line)
  return line
}

{ text[NR] = $0 }

END {
  old = squeeze(ENVIRON["OLD"])
  for (i = 1; i <= NR; i++) {
    distance = i > target ? i - target : target - i
    if (index(squeeze(text[i]), old) && (!found || distance < best)) {
      found = i
      best = distance
    }
  }
  if (!found) exit 1
  if (index(text[found], ENVIRON["OLD"])) {
    line = text[found]
    old = ENVIRON["OLD"]
  } else {
    match(text[found], /^[ \t]*/)
    indent = substr(text[found], 1, RLENGTH)
    line = indent squeeze(substr(text[found], RLENGTH + 1))
  }
  at = index(line, old)
  text[found] = substr(line, 1, at - 1) ENVIRON["NEW"] substr(line, at + length(old))
  for (i = 1; i <= NR; i++) print text[i] > FILENAME ".mutant"
  print found > FILENAME ".line"
}
