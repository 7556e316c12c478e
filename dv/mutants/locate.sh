# locate FILE LINE TEXT [REV]
# Prints the line of FILE that holds TEXT (tabs as spaces, outer blanks
# dropped): LINE if it still does, else the only line that does, else, when as
# many lines hold it as in FILE at git revision REV, the one of the rank that
# LINE had there, else "gone COUNT" with the number of lines that hold it.
locate() {
  local drawn=
  if [ -n "${4:-}" ]; then
    drawn=$(git show "$4:$1" 2> /dev/null | holders "$2" "$3" rank)
  fi
  holders "$2" "$3" "line $drawn" < "$1"
}

# the lines of standard input that hold TEXT, seen from LINE: with "rank" the
# rank of LINE among them and their count, with "line [RANK COUNT]" as locate
holders() {
  OLD=$2 awk -v n="$1" -v mode="$3" '
    {
      text = $0
      gsub(/\t/, " ", text)
      sub(/^ +/, "", text)
      sub(/ +$/, "", text)
    }
    text == ENVIRON["OLD"] { count++; held[count] = NR; if (NR == n) { at = NR; rank = count } }
    END {
      split(mode, word, " ")
      if (word[1] == "rank") {
        if (at) print rank, count
        exit
      }
      if (at) print at
      else if (count == 1) print held[1]
      else if (word[2] > 0 && word[3] == count) print held[word[2]]
      else print "gone " count + 0
    }'
}

# the commit that added row ID to TABLE, at which its line was drawn
drawn_at() {
  git log --format=%H -G "^$2"$'\t' -- "$1" 2> /dev/null | tail -n 1
}

# apply NEW at LINE of FILE, keeping its indent, into OUT
apply_row() {
  NEW=$3 awk -v n="$2" '
    NR == n { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
    { print }' "$1" > "$4"
}
