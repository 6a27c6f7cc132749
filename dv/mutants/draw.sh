#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw RTL lines and one-line faults for the mutant table
# ============================================================================
# Usage: draw.sh [--add COUNT] [--units "UNIT ..."] [--table FILE]
set -euo pipefail
shopt -u patsub_replacement 2> /dev/null || true
export LC_ALL=C
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
add=0
only_units=""
while [ $# -gt 0 ]; do
  case $1 in
    --add)   add=$2; shift 2 ;;
    --units) only_units=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    *) echo "draw.sh: unknown argument $1" >&2; exit 2 ;;
  esac
done

# ----------------------------------------------------------------------------
# Units and their files
# ----------------------------------------------------------------------------
units=(stagger signature sync_ctrl store_fifo state_ckpt replay_log recovery)
declare -A unit_files=(
  [stagger]="rtl/bya_stagger*.sv"
  [signature]="rtl/bya_signature*.sv rtl/bya_crc64.sv"
  [sync_ctrl]="rtl/bya_sync_ctrl*.sv"
  [store_fifo]="rtl/bya_store_fifo*.sv"
  [state_ckpt]="rtl/bya_state_ckpt*.sv rtl/bya_secded_pkg.sv"
  [replay_log]="rtl/bya_replay_log*.sv rtl/bya_ram_sp.sv"
  [recovery]="rtl/bya_recovery*.sv"
  [capture]="rtl/bya_voter_capture.sv"
  [frame_seq]="rtl/bya_voter_frame_seq.sv"
  [vote]="rtl/bya_voter_vote*.sv"
  [drift]="rtl/bya_voter_drift.sv"
  [regs]="rtl/bya_voter_regs.sv"
  [foc_capture]="rtl/bya_foc_capture.sv"
  [foc_seq]="rtl/bya_foc_seq.sv"
  [foc_pwm]="rtl/bya_foc_pwm.sv rtl/bya_foc_sync.sv"
  [foc_cordic]="rtl/bya_foc_cordic.sv"
  [foc_step]="rtl/bya_foc_transform.sv rtl/bya_foc_pi.sv rtl/bya_foc_vlimit.sv rtl/bya_foc_modulator.sv"
  [foc_regs]="rtl/bya_foc_regs.sv rtl/bya_foc_status.sv"
)
# The units of the sensor voter and of the current-loop controller are drawn
# only when --units names them, so a draw of the checker without --units
# keeps its list and quotas
if [ -n "$only_units" ]; then
  read -r -a units <<< "$only_units"
fi
for unit in "${units[@]}"; do
  [ -n "${unit_files[$unit]:-}" ] || { echo "draw.sh: unknown unit $unit" >&2; exit 2; }
  for file in ${unit_files[$unit]}; do
    [ -f "$file" ] || { echo "draw.sh: missing $file" >&2; exit 1; }
  done
done

# ----------------------------------------------------------------------------
# Draw size and seed
# ----------------------------------------------------------------------------
# The first draw writes 30 rows into a new table. A later one needs --add and
# only appends.
if [ "$add" = 0 ]; then
  [ ! -e "$table" ] || { echo "draw.sh: $table exists; later draws take --add COUNT" >&2; exit 1; }
  count=30
  first_id=1
else
  [ -f "$table" ] || { echo "draw.sh: no table $table to add to" >&2; exit 1; }
  count=$add
  # Ids are never reused, so removed rows count too
  removed=$(dirname "$table")/removed.tsv
  last_id=$(cat "$table" "$(test -f "$removed" && echo "$removed" || echo /dev/null)" |
    awk -F'\t' '/^M[0-9]+\t/ {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 0}')
  first_id=$((last_id + 1))
fi

# Each draw has its own fixed stream, named by the first id it writes
seed="bya-dcls-mutants-$first_id"
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed$1" -nosalt < /dev/zero 2> /dev/null
}
command -v openssl > /dev/null || { echo "draw.sh: openssl is needed for the seeded stream" >&2; exit 1; }

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
# A candidate is a line of logic with at least one operator that the fault
# list can change. Declarations, generate-time checks and comments are left
# out. Control lines hold a condition or a handshake, pointer, count or state
# name; all other candidates are datapath.
for unit in "${units[@]}"; do
  for file in ${unit_files[$unit]}; do
    awk -v unit="$unit" -v file="$file" '
      BEGIN {
        control = "(^|[^a-z])(if|case|state|fsm|valid|ready|en|enable|ptr|count|cnt|full|empty|halt|" \
                  "flush|busy|pend|pending|req|start|done|last|push|pop|sel|grant|active|stall|close|" \
                  "confirm|mismatch|rollback|apply|timeout|wdog|watchdog|idle|fire|inflight|level|mode|" \
                  "head|tail|fill|free|left|budget|window|escalate|safe)([^a-z]|$)"
        skip = "^(logic|input|output|inout|parameter|localparam|typedef|import|export|module|endmodule|" \
               "package|endpackage|function|endfunction|task|endtask|genvar|bit|int|byte|wire|reg)([^a-z_]|$)"
      }
      {
        text = $0
        sub(/\/\/.*/, "", text)
        gsub(/^[ \t]+|[ \t]+$/, "", text)
        if (text == "" || text ~ skip || text ~ /\$(error|fatal|warning|info|display)/) next
        if (text ~ /^(end|begin|else|default|endcase|endgenerate|generate)/ && text !~ /[=<>&|^+!~?-]/) next
        if (text ~ /^(for|while) *\(/) next
        if (text ~ /\t/ || text ~ /rst_n/) next
        kind = (tolower(text) ~ control || text ~ /\?/) ? "control" : "datapath"
        if (text ~ / (==|!=|&&|\|\||<|>=|>|\+|-|&|\||\^) / || text ~ /[0-9]+'\''b[01]/ ||
            text ~ /^(end else )?if \(/ || text ~ /\[[0-9]+\]/ || text ~ /[!~][a-z(]/)
          print unit "\t" kind "\t" file "\t" FNR "\t" text
      }' "$file"
  done
done > "$work/candidates.tsv"

# Lines already in the table are not drawn again
if [ -f "$table" ]; then
  awk -F'\t' '/^M[0-9]+\t/ {print $4 "\t" $6}' "$table" > "$work/taken.tsv"
  awk -F'\t' 'NR == FNR {taken[$0] = 1; next} !(($3 "\t" $5) in taken)' \
    "$work/taken.tsv" "$work/candidates.tsv" > "$work/free.tsv"
  mv "$work/free.tsv" "$work/candidates.tsv"
fi

# ----------------------------------------------------------------------------
# Quotas
# ----------------------------------------------------------------------------
# Half the rows are control and half datapath, with the same share for every
# unit. What does not divide evenly goes to the units with the most lines of
# that kind.
declare -A quota
n_units=${#units[@]}
for kind in control datapath; do
  if [ $kind = control ]; then want=$(( (count + 1) / 2 )); else want=$(( count / 2 )); fi
  rank=0
  while read -r unit; do
    quota[$unit.$kind]=$(( want / n_units + (rank < want % n_units ? 1 : 0) ))
    rank=$((rank + 1))
  done < <(for unit in "${units[@]}"; do
             printf '%s %s\n' "$(awk -F'\t' -v u="$unit" -v k="$kind" '$1 == u && $2 == k' \
                                "$work/candidates.tsv" | wc -l)" "$unit"
           done | sort -k1,1nr -k2,2 | awk '{print $2}')
done

: > "$work/drawn.tsv"
for unit in "${units[@]}"; do
  for kind in control datapath; do
    want=${quota[$unit.$kind]:-0}
    [ "$want" -gt 0 ] || continue
    awk -F'\t' -v u="$unit" -v k="$kind" '$1 == u && $2 == k' "$work/candidates.tsv" > "$work/pool.tsv"
    have=$(wc -l < "$work/pool.tsv")
    if [ "$have" -lt "$want" ]; then
      echo "draw.sh: $unit has $have $kind lines, $want wanted" >&2
      exit 1
    fi
    shuf --random-source=<(random_source "$unit.$kind") -n "$want" "$work/pool.tsv" >> "$work/drawn.tsv"
  done
done

# ----------------------------------------------------------------------------
# Faults
# ----------------------------------------------------------------------------
# The operators are tried in this order, starting at a place that moves on
# with each row so that the draw uses the whole list.
operators=(eq_ne ne_eq and_or or_and lt_le ge_gt gt_ge plus_minus minus_plus
           bit_flip negate index and_bitor or_bitand xor_xnor drop_not)

bit_pattern="([0-9]+'b)([01])"
negate_block='^((end else )?if \()(.*)(\) begin)$'
negate_plain='^((end else )?if \()(.*)(\))$'
index_pattern='\[([0-9]+)\]'
not_pattern='(^|[^a-zA-Z0-9_])([!~])([a-zA-Z_(])'

mutate() {
  local operator=$1 text=$2
  case $operator in
    eq_ne)      [[ $text == *" == "* ]] && echo "${text/ == / != }" ;;
    ne_eq)      [[ $text == *" != "* ]] && echo "${text/ != / == }" ;;
    and_or)     [[ $text == *" && "* ]] && echo "${text/ && / || }" ;;
    or_and)     [[ $text == *" || "* ]] && echo "${text/ || / && }" ;;
    lt_le)      [[ $text == *" < "* ]] && echo "${text/ < / <= }" ;;
    ge_gt)      [[ $text == *" >= "* ]] && echo "${text/ >= / > }" ;;
    gt_ge)      [[ $text == *" > "* ]] && echo "${text/ > / >= }" ;;
    plus_minus) [[ $text == *" + "* ]] && echo "${text/ + / - }" ;;
    minus_plus) [[ $text == *" - "* ]] && echo "${text/ - / + }" ;;
    and_bitor)  [[ $text == *" & "* ]] && echo "${text/ & / | }" ;;
    or_bitand)  [[ $text == *" | "* ]] && echo "${text/ | / & }" ;;
    xor_xnor)   [[ $text == *" ^ "* ]] && echo "${text/ ^ / ~^ }" ;;
    bit_flip)
      if [[ $text =~ $bit_pattern ]]; then
        local old=${BASH_REMATCH[0]} new
        new=${BASH_REMATCH[1]}$(( 1 - BASH_REMATCH[2] ))
        echo "${text/$old/$new}"
      fi ;;
    negate)
      # Only a condition that closes on the same line
      if [[ $text =~ $negate_block ]]; then
        echo "${BASH_REMATCH[1]}!(${BASH_REMATCH[3]})${BASH_REMATCH[4]}"
      elif [[ $text =~ $negate_plain ]]; then
        echo "${BASH_REMATCH[1]}!(${BASH_REMATCH[3]})${BASH_REMATCH[4]}"
      fi ;;
    index)
      if [[ $text =~ $index_pattern ]]; then
        local n=${BASH_REMATCH[1]} m
        m=$(( n > 0 ? n - 1 : n + 1 ))
        echo "${text/\[$n\]/[$m]}"
      fi ;;
    drop_not)
      if [[ $text =~ $not_pattern ]]; then
        local old=${BASH_REMATCH[0]}
        echo "${text/"$old"/${BASH_REMATCH[1]}${BASH_REMATCH[3]}}"
      fi ;;
  esac
}

# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row is a one-line RTL fault that run.sh applies to a"
    echo "# copy of the repository, never to the design itself. Rows come from draw.sh."
    printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\tresult\n'
  } > "$table"
fi

id=$first_id
row=0
while IFS=$'\t' read -r unit kind file line text; do
  new=""
  for ((k = 0; k < ${#operators[@]}; k++)); do
    operator=${operators[$(( (row + k) % ${#operators[@]} ))]}
    new=$(mutate "$operator" "$text" || true)
    [ -n "$new" ] && [ "$new" != "$text" ] && break
    new=""
  done
  [ -n "$new" ] || { echo "draw.sh: no fault fits $file:$line" >&2; exit 1; }
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t\t\n' "$id" "$unit" "$kind" "$file" "$line" "$text" "$new" >> "$table"
  id=$((id + 1))
  row=$((row + 1))
done < "$work/drawn.tsv"

echo "draw.sh: $row rows written to $table (seed $seed)"
