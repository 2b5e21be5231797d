# Fixed fault operators. mode=list keeps lines where one applies, mode=mutate picks one.
# Input fields: file, line, text, then a class or block field that is passed on.

function swap(text, from, to,    at) {
  at = index(text, from)
  if (at == 0) return ""
  return substr(text, 1, at - 1) to substr(text, at + length(from))
}

function fault(op, text,    head, value, digits) {
  if (op == "eq_to_ne") return swap(text, " == ", " != ")
  if (op == "ne_to_eq") return swap(text, " != ", " == ")
  if (op == "and_to_or") return swap(text, " && ", " || ")
  if (op == "or_to_and") return swap(text, " || ", " && ")
  if (op == "add_to_sub") return swap(text, " + ", " - ")
  if (op == "sub_to_add") return swap(text, " - ", " + ")
  if (op == "lt_to_le") return swap(text, " < ", " <= ")
  if (op == "ge_to_gt") return swap(text, " >= ", " > ")
  if (op == "gt_to_ge") return swap(text, " > ", " >= ")
  if (op == "one_to_zero") return swap(text, "1'b1", "1'b0")
  if (op == "zero_to_one") return swap(text, "1'b0", "1'b1")
  if (op == "const_plus_one") {
    if (!match(text, /[0-9]+'d[0-9]+/)) return ""
    head = substr(text, RSTART, RLENGTH)
    digits = head
    sub(/.*'d/, "", digits)
    value = head
    sub(/'d.*/, "'d" (digits + 1), value)
    return substr(text, 1, RSTART - 1) value substr(text, RSTART + RLENGTH)
  }
  if (op == "invert_condition") {
    if (!match(text, /if \(.*\) begin$/)) return ""
    return substr(text, 1, RSTART - 1) "if (!(" substr(text, RSTART + 4, RLENGTH - 11) ")) begin"
  }
  return ""
}

BEGIN {
  FS = "\t"
  OFS = "\t"
  op_count = split("eq_to_ne ne_to_eq and_to_or or_to_and add_to_sub sub_to_add lt_to_le ge_to_gt " \
        "gt_to_ge one_to_zero zero_to_one const_plus_one invert_condition", ops, " ")
  row = 0
}

{
  file = $1
  line = $2
  text = $3
  found = 0
  for (i = 1; i <= op_count; i++) {
    if (fault(ops[i], text) != "") usable[++found] = ops[i]
  }
  if (found == 0) next
  if (mode == "list") {
    print
    next
  }
  # The operator is taken in turn from those that apply, so the list is used evenly
  op = usable[(row % found) + 1]
  print first_id + row, file, line, $4, op, text, fault(op, text)
  row++
}
