#!/usr/bin/env bash
# usage: draw.sh [-n count] [-s seed] [-t table] rtl_file...
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
count=30
seed=""
table="$here/mutants.tsv"

while getopts "n:s:t:" option; do
  case $option in
    n) count=$OPTARG ;;
    s) seed=$OPTARG ;;
    t) table=$OPTARG ;;
    *) echo "usage: draw.sh [-n count] [-s seed] [-t table] rtl_file..." >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [ $# -eq 0 ]; then
  echo "draw.sh: no RTL files given" >&2
  exit 2
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

if [ ! -f "$table" ]; then
  printf 'id\tfile\tline\told\tnew\ttest\tstatus\n' > "$table"
fi

# next id, and the default seed follows from it so that every draw differs
last=$(awk -F'\t' 'NR > 1 && $1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
seed=${seed:-draw-$((last + 1))}
python3 "$here/mutants.py" random "$seed" > "$work/random"

# candidates not drawn before, by file and old text
python3 "$here/mutants.py" candidates "$@" > "$work/all"
awk -F'\t' 'NR == FNR { if (FNR > 1) seen[$2 "\t" $4] = 1; next }
            !(($1 "\t" $5) in seen)' "$table" "$work/all" > "$work/fresh"

control_count=$(( (count + 1) / 2 ))
datapath_count=$(( count - control_count ))
awk -F'\t' '$3 == "control"' "$work/fresh" | shuf --random-source="$work/random" -n "$control_count" > "$work/picked"
awk -F'\t' '$3 == "datapath"' "$work/fresh" | shuf --random-source="$work/random" -n "$datapath_count" >> "$work/picked"

drawn=0
while IFS=$'\t' read -r file line class operators old; do
  operator=$(tr ',' '\n' <<< "$operators" | shuf --random-source="$work/random" -n 1)
  new=$(python3 "$here/mutants.py" render "$file" "$line" "$operator")
  last=$((last + 1))
  printf 'm%03d\t%s\t%s\t%s\t%s\t-\topen\n' "$last" "$file" "$line" "$old" "$new" >> "$table"
  drawn=$((drawn + 1))
  echo "m$(printf '%03d' "$last") $class $operator $file:$line"
done < "$work/picked"

echo "drew $drawn rows (seed $seed) into $table"
if [ "$drawn" -lt "$count" ]; then
  echo "draw.sh: only $drawn of $count candidates were left" >&2
fi
