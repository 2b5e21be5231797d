#!/usr/bin/env bash
# Draw mutant lines across rtl/ into dv/mutants/mutants.tsv: draw.sh [CONTROL_ROWS DATA_ROWS [FOLDER...]]
# An existing table is never redrawn. Later draws only append rows on lines not yet in it.
set -euo pipefail

table=dv/mutants/mutants.tsv
control_rows=${1:-15}
data_rows=${2:-15}
shift $(($# < 2 ? $# : 2))
folders=("${@:-rtl}")
seed=stanwood-prml-mutants
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Candidate lines: RTL logic with at least one operator from the list in apply.awk.
# Packages, include files, the generated reciprocal table, declarations, loop headers,
# asynchronous reset tests, assertions and checker blocks under `ifndef SYNTHESIS are
# left out. The fourth field
# marks lines inside an always_ff block.
find "${folders[@]}" -name '*.sv' ! -name '*_pkg.sv' ! -path 'rtl/include/*' ! -name 'sw_interp_recip_rom.sv' |
  LC_ALL=C sort |
  while read -r file; do
    awk -v file="$file" '
      /^`ifndef SYNTHESIS/ { skip = 1 }
      /^`endif/ { if (skip) { skip = 0; next } }
      skip { next }
      /^  always_ff/ { in_ff = 1 }
      /^  end$/ { in_ff = 0 }
      /^[[:space:]]*(\/\/|$)/ { next }
      /^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import|module|function|return|for \(|`)/ { next }
      /SW_ASSERT|SW_COVER|\$display|\$error|if \(!rst_ni\)/ { next }
      { print file "\t" FNR "\t" $0 "\t" (in_ff ? "ff" : "comb") }
    ' "$file"
  done >"$work/lines.tsv"

awk -f dv/mutants/apply.awk -v mode=list "$work/lines.tsv" >"$work/candidates.tsv"

# Control lines sit in an always_ff block, name a valid, ready, state, counter, enable,
# reset, load, switch, lock, tag or flag signal, or hold a branch condition. Every other
# line is data.
control_pattern='valid|ready|state|count|cnt|ptr|enable|rst|reset|load|switch|lock|tag|flag|fresh|first|armed|done|full|empty|^[[:space:]]*(end else )?if \(|^[[:space:]]*case'
awk -F '\t' -v pattern="$control_pattern" 'BEGIN { OFS = "\t" }
  { print $1, $2, $3, ($4 == "ff" || $3 ~ pattern) ? "control" : "data" }' "$work/candidates.tsv" >"$work/classed.tsv"

# Lines already drawn stay out of later draws
next_id=1
if [ -f "$table" ]; then
  tail -n +2 "$table" | awk -F '\t' '{ print $2 "\t" $3 }' >"$work/taken.tsv"
  next_id=$(($(tail -n +2 "$table" | cut -f1 | sort -n | tail -n 1) + 1))
else
  : >"$work/taken.tsv"
  printf 'id\tfile\tline\tclass\toperator\told\tnew\ttest\n' >"$table"
fi
awk -F '\t' 'FILENAME == ARGV[1] { taken[$1 "\t" $2] = 1; next } !(($1 "\t" $2) in taken)' \
  "$work/taken.tsv" "$work/classed.tsv" >"$work/free.tsv"

# One draw per class with a fixed random source
for class in control data; do
  rows=$control_rows
  [ "$class" = data ] && rows=$data_rows
  awk -F '\t' -v class="$class" '$NF == class' "$work/free.tsv" |
    shuf --random-source=<(yes "$seed-$class") -n "$rows"
done >"$work/drawn.tsv"

# Fault, mutated text and the test named for each file
awk -f dv/mutants/apply.awk -v mode=mutate -v first_id="$next_id" "$work/drawn.tsv" |
  while IFS=$'\t' read -r id file line class operator old new; do
    case "$file" in
      rtl/adeq/*) test=adeq_long ;;
      rtl/asym/*) test=asym_limit ;;
      rtl/defect/*) test=defect_reset ;;
      rtl/viterbi/* | rtl/top/sw_detect_select.sv) test=viterbi_long ;;
      rtl/detect/* | rtl/common/sw_word_delay.sv) test=detect_long ;;
      rtl/framer/*) test=framer_random ;;
      rtl/front_end/sw_fe_decim.sv) test=fe_decim ;;
      rtl/front_end/sw_fe_fir.sv) test=fe_fir ;;
      rtl/front_end/sw_front_end.sv) test=fe_switch ;;
      rtl/front_end/*) test=fe_clip ;;
      rtl/interp/*) test=interp_rates ;;
      rtl/lqc/*) test=lqc_random ;;
      rtl/output/*) test=out_fifo_random ;;
      rtl/qmon/sw_qmon_average.sv) test=qmon_averages ;;
      rtl/qmon/sw_qmon_capture.sv) test=qmon_stop ;;
      rtl/qmon/sw_qmon_regs.sv) test=qmon_regs ;;
      rtl/qmon/sw_qmon_runs.sv) test=qmon_hist_noisy ;;
      rtl/qmon/*) test=qmon_reset ;;
      rtl/regs/*) test=regs_directed ;;
      rtl/timing/*) test=timing_loop_random ;;
      *) test=top_reset_traffic ;;
    esac
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$class" "$operator" "$old" "$new" "$test"
  done >>"$table"

echo "$(awk -F '\t' -v first="$next_id" 'NR > 1 && $1 >= first' "$table" | wc -l) rows added to $table"
