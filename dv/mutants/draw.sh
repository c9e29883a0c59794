#!/usr/bin/env bash
# Draws mutant lines into the table. Rows already drawn, or removed, are never drawn again
# and never rewritten, so a later draw only tops each kind up to the count given. Files named
# after the count limit the draw, and the count, to those files. A file given as
# file:first-last,line,... limits them to those lines of the committed tree.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
removed=dv/mutants/removed.tsv
per_kind=${1:-15}
shift $(($# > 0 ? 1 : 0))
seed=$(cat dv/mutants/seed)

# reproducible byte stream for shuf, as in the coreutils manual
stream() {
  openssl enc -aes-256-ctr -md sha256 -pass pass:"$seed:$1" -nosalt </dev/zero 2>/dev/null
}

default_test() {
  case $1 in
    rtl/preeq/*) echo preeq/rand_4x ;;
    rtl/timing/nrc_nco.sv | rtl/timing/nrc_interp.sv) echo nco_interp/random_mode-0 ;;
    rtl/timing/nrc_timing.sv | rtl/timing/nrc_timing_*.sv) echo timing/random_mode-0 ;;
    rtl/detect/nrc_viterbi* | rtl/detect/nrc_sova*) echo detector/pr3443_run3_mixed_noisy ;;
    rtl/frame/nrc_outbuf.sv) echo outbuf/random_stall ;;
    rtl/top/nrc_apb_* | rtl/top/nrc_regbank*) echo apb/rw_random_near ;;
    rtl/detect/nrc_xtc.sv | rtl/top/nrc_rdc4.sv) echo top4/xtc_subtract_on ;;
    *) echo top/read_4x ;;
  esac
}

if [[ ! -f $table ]]; then
  {
    echo "# deliberate test bugs: each row is applied to a copy of the RTL by dv/mutants/run.py, never to the product"
    printf 'id\tfile\tline\tkind\toperator\told\tnew\ttest\twaiver\n'
  } >"$table"
fi
[[ -f $removed ]] || printf 'id\tfile\tline\told\treason\n' >"$removed"

# candidates not drawn before
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
limited=$(($# > 0))
: >"$work/ranges"
: >"$work/whole"
if ((limited)); then
  for item in "$@"; do
    file=${item%%:*}
    echo "$file" >>"$work/files"
    if [[ $item == *:* ]]; then
      tr , '\n' <<<"${item#*:}" | awk -F- -v file="$file" '
        $1 !~ /^[0-9]+$/ || (NF == 2 && $2 !~ /^[0-9]+$/) || NF > 2 { exit 1 }
        { print file "\t" $1 "\t" (NF == 2 ? $2 : $1) }' >>"$work/ranges" ||
        { echo "draw.sh: bad line list in $item" >&2; exit 1; }
    else
      echo "$file" >>"$work/whole"
    fi
  done
else
  git ls-files 'rtl/*.sv' | grep -v -e '_pkg\.sv$' -e '^rtl/lib/' >"$work/files"
  cp "$work/files" "$work/whole"
fi
sort -u "$work/files" | xargs python3 dv/mutants/operators.py list >"$work/listed"

# a file with line ranges keeps only the candidates inside them
awk -F'\t' '
  FILENAME == ARGV[1] { whole[$0] = 1; next }
  FILENAME == ARGV[2] { ranged[$1] = 1; first[++n] = $1; low[n] = $2; high[n] = $3; next }
  ($1 in whole) || !($1 in ranged) { print; next }
  { for (i = 1; i <= n; i++) if (first[i] == $1 && $2 >= low[i] && $2 <= high[i]) { print; next } }
' "$work/whole" "$work/ranges" "$work/listed" >"$work/all"
{
  awk -F'\t' '$1 ~ /^m[0-9]+$/ { print $2 "\t" $6 }' "$table"
  awk -F'\t' '$1 ~ /^m[0-9]+$/ { print $2 "\t" $4 }' "$removed"
} | sort -u >"$work/drawn"
awk -F'\t' 'FILENAME == ARGV[1] { seen[$0] = 1; next } !(($1 "\t" $5) in seen)' \
  "$work/drawn" "$work/all" >"$work/free"

last=$(grep -hv '^#' "$table" "$removed" | awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }')

for kind in control datapath; do
  # rows of a whole file count by file, rows of a ranged file by their text on a line in range
  have=$(awk -F'\t' -v kind="$kind" -v every="$((!limited))" '
    FILENAME == ARGV[1] { wanted[$0] = 1; next }
    FILENAME == ARGV[2] { inside[$1 "\t" $5] = 1; next }
    $4 == kind && (every || ($2 in wanted) || (($2 "\t" $6) in inside))' \
    "$work/whole" "$work/all" "$table" | wc -l)
  need=$((per_kind - have))
  ((need > 0)) || continue

  awk -F'\t' -v kind="$kind" '$3 == kind' "$work/free" |
    shuf -n "$need" --random-source=<(stream "$kind:$last") >"$work/picked"

  while IFS=$'\t' read -r file line _ operators old; do
    operator=$(tr , '\n' <<<"$operators" | shuf -n 1 --random-source=<(stream "$file:$line"))
    new=$(python3 dv/mutants/operators.py apply "$operator" "$old")
    last=$((last + 1))
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$last" "$file" "$line" "$kind" "$operator" \
      "$old" "$new" "$(default_test "$file")" >>"$table"
  done <"$work/picked"
done
