#!/usr/bin/env bash
# ============================================================================
# draw.sh  Draw one-line RTL faults into the mutant table
# ============================================================================
set -euo pipefail

usage="usage: [SINCE=rev] dv/mutants/draw.sh UNIT COUNT [control|datapath]"
unit=${1:?$usage}
count=${2:?$usage}
want_kind=${3:-}
since=${SINCE:-}

cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
dropped=dv/mutants/dropped.tsv
operators=dv/mutants/operators.txt
table_limit=30
kind_limit=15
delimiter=$'\001'
control_names='(^|[^a-z])(valid|ready|state|busy|stall|start|done|fault|err|error|irq|req|ack|grant|en|enable|last|first|full|empty|pending|armed|owner|sel|hit|match|flush|count|cnt|ptr|wrap|kill|halt|run|tag|head|tail)([^a-z]|$)'

fail() {
    echo "draw.sh: $*" >&2
    exit 1
}

[[ $count =~ ^[1-9][0-9]*$ ]] || fail "COUNT must be a positive number"
[[ -z $want_kind || $want_kind == control || $want_kind == datapath ]] || fail "$usage"
[[ -f $table && -f $operators ]] || fail "missing $table or $operators"

# Fixed byte stream for shuf, so that a draw is repeatable
stream() {
    python3 -c '
import hashlib, sys
seed = sys.argv[1].encode()
for block in range(4096):
    sys.stdout.buffer.write(hashlib.sha256(seed + block.to_bytes(4, "big")).digest())
' "$1" 2>/dev/null || true
}

classify() {
    local text=$1 target
    if [[ $text =~ (^|[^a-z_])(if|case|unique|priority)[[:space:]]*\( ]]; then
        echo control
        return
    fi
    target=${text%%<=*}
    [[ $target != "$text" ]] || target=${text%%=*}
    if [[ $target =~ $control_names ]]; then
        echo control
    else
        echo datapath
    fi
}

# Table state
rows=$(awk 'NR > 1 && NF' "$table" | wc -l)
if [[ -z $since ]]; then
    ((rows + count <= table_limit)) || fail "the table holds $rows rows, so $count more would pass $table_limit"
else
    git rev-parse --verify --quiet "$since^{commit}" >/dev/null || fail "SINCE=$since names no commit"
fi
# Rows that left the table keep their numbers and lines, so neither is drawn again
[[ -f $dropped ]] || fail "missing $dropped"
last_id=$(awk -F'\t' 'FNR > 1 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table" "$dropped")
drawn=$(awk -F'\t' 'FNR > 1 { print $3 ":" $4 }' "$table" "$dropped")
declare -A kinds=(
    [control]=$(awk -F'\t' 'NR > 1 && $5 == "control"' "$table" | wc -l)
    [datapath]=$(awk -F'\t' 'NR > 1 && $5 == "datapath"' "$table" | wc -l)
)

# A draw on changed lines adds rows past the table limit and keeps its own
# balance, at most half of the draw rounded up being of one kind
if [[ -n $since ]]; then
    kinds=([control]=0 [datapath]=0)
    kind_limit=$(((count + 1) / 2))
fi

# Lines that hold logic
shopt -s nullglob
files=(rtl/"$unit"/*.sv)
((${#files[@]} > 0)) || fail "rtl/$unit holds no RTL"
candidates=$(awk '
    /^[[:space:]]*(\/\/|$)/ { next }
    /^[[:space:]]*(input|output|inout|parameter|localparam|typedef|import|module|endmodule|package|endpackage|interface|modport|genvar|function|endfunction|task|endtask|`)/ { next }
    /^[[:space:]]*(logic|wire|bit|int|integer|byte)[[:space:]]/ { next }
    /\t/ { next }
    /(<=|[^=!<>]=[^=]|\?|if \(|case \(|==|!=)/ { print FILENAME "\t" FNR }
' "${files[@]}")
[[ -n $candidates ]] || fail "rtl/$unit holds no line with logic"

# Lines added or changed since the revision, by their new line numbers
if [[ -n $since ]]; then
    changed=$(git diff --no-color --no-ext-diff --src-prefix=a/ --dst-prefix=b/ -U0 "$since" -- "rtl/$unit" | awk '
        /^\+\+\+ / { file = substr($2, 3); next }
        /^@@ / {
            split($3, span, ",")
            first = substr(span[1], 2) + 0
            size = (2 in span) ? span[2] + 0 : 1
            for (k = 0; k < size; k++) print file "\t" first + k
        }
    ')
    [[ -n $changed ]] || fail "rtl/$unit has no line changed since $since"
    candidates=$(grep -xF -f <(printf '%s\n' "$changed") <<<"$candidates" || true)
    [[ -n $candidates ]] || fail "rtl/$unit has no changed line with logic since $since"
fi

mapfile -t names < <(awk -F'\t' '!/^#/ && NF == 3 { print $1 }' "$operators")
mapfile -t patterns < <(awk -F'\t' '!/^#/ && NF == 3 { print $2 }' "$operators")
mapfile -t replacements < <(awk -F'\t' '!/^#/ && NF == 3 { print $3 }' "$operators")

# Draw
added=0
while IFS=$'\t' read -r file line; do
    ((added < count)) || break
    grep -qxF "$file:$line" <<<"$drawn" && continue

    text=$(sed -n "${line}p" "$file")
    old=$(sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//' <<<"$text")
    kind=$(classify "$old")
    [[ -z $want_kind || $kind == "$want_kind" ]] || continue
    ((kinds[$kind] < kind_limit)) || continue

    choices=()
    for index in "${!names[@]}"; do
        new=$(sed -E "s${delimiter}${patterns[index]}${delimiter}${replacements[index]}${delimiter}" <<<"$old")
        [[ $new != "$old" ]] && choices+=("$index")
    done
    ((${#choices[@]} > 0)) || continue

    pick=$(printf '%s\n' "${choices[@]}" | shuf -n 1 --random-source=<(stream "$file:$line"))
    new=$(sed -E "s${delimiter}${patterns[pick]}${delimiter}${replacements[pick]}${delimiter}" <<<"$old")

    last_id=$((last_id + 1))
    id=$(printf 'M%03d' "$last_id")
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" >>"$table"
    printf '%s  %-8s %s:%s  %s\n      %s\n   -> %s\n' "$id" "$kind" "$file" "$line" "${names[pick]}" "$old" "$new"
    added=$((added + 1))
    kinds[$kind]=$((kinds[$kind] + 1))
done < <(shuf --random-source=<(stream "mutants:$unit") <<<"$candidates")

echo "draw.sh: $added rows added for $unit"
((added == count)) || fail "rtl/$unit had only $added more lines that fit the draw"
