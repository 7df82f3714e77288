# OLD to NEW on the line nearest to target that holds OLD
{ text[NR] = $0 }

END {
  for (i = 1; i <= NR; i++) {
    distance = i > target ? i - target : target - i
    if (index(text[i], ENVIRON["OLD"]) && (!found || distance < best)) {
      found = i
      best = distance
    }
  }
  if (!found) exit 1
  at = index(text[found], ENVIRON["OLD"])
  text[found] = substr(text[found], 1, at - 1) ENVIRON["NEW"] substr(text[found], at + length(ENVIRON["OLD"]))
  for (i = 1; i <= NR; i++) print text[i] > FILENAME ".mutant"
  print found > FILENAME ".line"
}
