# locate FILE LINE TEXT
# Prints the line of FILE that holds TEXT (tabs as spaces, outer blanks
# dropped): LINE if it still does, else the only line that does, else
# "gone COUNT" with the number of lines that hold it.
locate() {
  OLD=$3 awk -v n="$2" '
    {
      text = $0
      gsub(/\t/, " ", text)
      sub(/^ +/, "", text)
      sub(/ +$/, "", text)
    }
    text == ENVIRON["OLD"] { count++; last = NR; if (NR == n) at = NR }
    END {
      if (at) print at
      else if (count == 1) print last
      else print "gone " count + 0
    }' "$1"
}

# apply NEW at LINE of FILE, keeping its indent, into OUT
apply_row() {
  NEW=$3 awk -v n="$2" '
    NR == n { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
    { print }' "$1" > "$4"
}
