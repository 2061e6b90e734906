#!/usr/bin/env python3
# ==============================================================================
# dc_alternatives.py
# Write a data cache model copy with one rule changed
# ==============================================================================
#
# usage: dc_alternatives.py NAME SOURCE OUTPUT
#
# These are deliberate test changes, applied to a copy in the build folder to
# show that the model fails without the rule. They never enter the models.

import sys

# link model

NO_PROBE_HOLD = [
    ("    & !(cache[c].hold_valid & cache[c].hold_line = chan_b[c].msg[0].line)\n",
     ""),
]

PROBE_IGNORES_LOCK = [
    ("    & !(cache[c].lock & holds(c, chan_b[c].msg[0].line))\n", ""),
]

PROBE_BEFORE_RELEASE = [
    ('''    & !(cache[c].wb_valid & cache[c].wb_filled & !cache[c].wb_sent
        & cache[c].wb_line = chan_b[c].msg[0].line)
''', ""),
]

ACQUIRE_BEFORE_RELEASE_ACK = [
    ("    & !(cache[c].wb_valid & cache[c].wb_line = cache[c].mshr_line)\n", ""),
    ("""  if cache[c].wb_valid & cache[c].wb_line = l then
    -- retry WB_LINE""",
     """  if false then"""),
    ("""        elsif cache[c].wb_valid & cache[c].wb_line = l then
          -- replay WB_LINE""",
     """        elsif false then"""),
]

MATCH_FILLED_MSHR = [
    ('''  return cache[c].mshr_valid & cache[c].mshr_line = l
       & cache[c].mshr_phase != MS_ACK;''',
     '''  return cache[c].mshr_valid & cache[c].mshr_line = l;'''),
]

# pipeline model

NO_LOCKED_LOAD_CHECK = [
    ("            if locked_load_of(l) | lock_holds(l) then",
     "            if lock_holds(l) then"),
]

NO_LOCK_HIT_REPLAY = [
    ("          if l2.lock & (l2.met | (st_we & st_way = l2.way)) then",
     "          if false then"),
]

NO_LEAVING = [
    ('''        elsif hit & leaving(w) then
          opens := true;
''', ""),
    ("        if l1.lock & leaving(w) then", "        if false then"),
]

LOCKED_LOAD_S_FIRST = [
    ('''        if l1.lock & leaving(w) then
          -- replay LEAVING, ahead of the miss of a line in S
        elsif l1.lock & !unique[w] then''',
     '''        if l1.lock & !unique[w] then'''),
    ('''        elsif l1.lock & lock_valid then
          -- replay LOCK_BUSY''',
     '''        elsif l1.lock & (leaving(w) | lock_valid) then'''),
]

LEAVING_CLEARS_IN_S1 = [
    ("""        -- the victim stays leaving to the end of S1
        evicted := true;
""",
     """        mshr[id].victim := false;
        evicted := true;
"""),
]

SLOT_IN_TAG_WRITE = [
    ("    elsif pending.op != OP_NONE & !ready & !tag_write then",
     "    elsif pending.op != OP_NONE & !ready then"),
]

WINDOW_REOPENS = [
    ('''          assert !s1.resend "resend refused inside a window";
''',
     '''          assert !s1.resend "resend refused inside a window";
          set_window[t] := true;
'''),
]

DRAIN_RUN = [
    ("  DRAIN_RUN      : false;", "  DRAIN_RUN      : true;"),
]

ALTERNATIVES = {
    "no_probe_hold":              NO_PROBE_HOLD,
    "probe_ignores_lock":         PROBE_IGNORES_LOCK,
    "probe_before_release":       PROBE_BEFORE_RELEASE,
    "acquire_before_release_ack": ACQUIRE_BEFORE_RELEASE_ACK,
    "match_filled_mshr":          MATCH_FILLED_MSHR,
    "no_locked_load_check":       NO_LOCKED_LOAD_CHECK,
    "no_lock_hit_replay":         NO_LOCK_HIT_REPLAY,
    "no_leaving":                 NO_LEAVING,
    "locked_load_s_first":        LOCKED_LOAD_S_FIRST,
    "leaving_clears_in_s1":       LEAVING_CLEARS_IN_S1,
    "slot_in_tag_write":          SLOT_IN_TAG_WRITE,
    "window_reopens":             WINDOW_REOPENS + DRAIN_RUN,
}


def main():
    name, source, output = sys.argv[1:4]
    text = open(source).read()
    for old, new in ALTERNATIVES[name]:
        if text.count(old) != 1:
            sys.exit("%s: anchor not found once in %s: %r" % (name, source, old[:60]))
        text = text.replace(old, new)
    open(output, "w").write(text)


if __name__ == "__main__":
    main()
