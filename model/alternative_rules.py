#!/usr/bin/env python3
# ==============================================================================
# alternative_rules.py
# Write a model copy with one rule changed
# ==============================================================================
#
# usage: alternative_rules.py NAME SOURCE OUTPUT
#
# These are deliberate test changes, applied to a copy in the build folder to
# show that the model fails without the rule. They never enter the models.

import re
import sys

STALE_MARKS_OFF = [
    ("new_drain.stale := refused[t];", "new_drain.stale := false;"),
    ("            drain_c1.stale := true;", "            drain_c1.stale := false;"),
    ('''        assert sq[t][s].state = ST_SENT "drain response for a store not in flight";
        if drain_c2.answer = DRAIN_ACK then''',
     '''        if drain_c2.answer = DRAIN_ACK then
          assert sq[t][s].state = ST_SENT "drain ack for a store not in flight";'''),
    ("            if v > s & sq[t][v].state = ST_SENT then",
     "            if sq[t][v].state = ST_SENT then"),
]

MARK_LATE = [
    ("  mark := youngest_tag(held, searched);", "  mark := held;"),
]

EXEMPT_ALWAYS = [
    ("      if !st[f].searched | ld[x].filt_one then", "      if true then"),
]

NO_FILTER = [
    ('''  if ld[x].filt_hit then
    for y : store_t do''',
     '''  if false then
    for y : store_t do'''),
]

NO_PRECOMMIT_SEARCH = [
    ('''      precommit[search_next(0)] := true;
      searching[search_next(0)] := true;''',
     '''      precommit[search_next(0)] := true;'''),
]

NO_COHERENCE = [
    ('''      for x : load_t do
        if ld_thread(x) != u & issued[x] & ld_word[x] = st_word[s] then''',
     '''      for x : load_t do
        if false & ld_thread(x) != u & issued[x] & ld_word[x] = st_word[s] then'''),
]

ROW_BEATS_CLEAR = [
    ('''            ld[x].row[y] := ld[x].vector[y] & st_valid(y) & !complete_end[y]''',
     '''            ld[x].row[y] := ld[x].vector[y] & st_valid(y)
                            & !(old_st[y].state = SS_QUEUED & old_st[y].addr
                                & old_st[y].data)'''),
    ("ruleset program : program_t do", "ruleset program : 1..1 do"),
]

# One program reaches few of the covers, so they are made always true.
COVERS_OFF = [(re.compile(r'^(cover "[^"]*"\n)', re.M), r"\g<1>  true |", "every")]

REPORT_IGNORES_MARKS = [
    ("             | old_ld[x].mark = NO_STORE | !at_least(old_ld[x].mark, y)",
     "             | true"),
]

COHERENCE_AT_ACK = [
    ('''      -- coherence search of the other thread's loads, at acceptance
      for x : load_t do
        if ld_thread(x) != u & issued[x] & ld_word[x] = st_word[s] then''',
     '''      for x : load_t do
        if false then'''),
    ('''          freed[s] := true;
''',
     '''          freed[s] := true;
          for x : load_t do
            if ld_thread(x) != u & issued[x] & ld_word[x] = st_word[s] then
              if exists o : load_t do
                   ld_older_ld(o, x) & !ld_bound(o)
                   & (!ld[o].addr | ld_word[o] = ld_word[x])
                 end then
                new_flag[x] := true;
              endif;
            endif;
          endfor;
'''),
]

WALK_MARK_ANY = [
    ("    elsif !at_least(f, mark) then",
     "    elsif !walked & !at_least(f, mark) then"),
]

WALK_EXEMPT_FP = [
    ("  target := filter_target(x, (match = MATCH_FULL ? f : NO_STORE));",
     "  target := filter_target(x, (match = MATCH_FULL ? (walked ? ld[x].fp : f)\n"
     "                                                : NO_STORE));"),
]

REQUEST_AFTER_TRAINING = [
    ('''    if train_wait > 0 then
      train_wait := train_wait - 1;
    endif;
    if oldest != NO_LOAD & oldest != request then
      train_wait := TRAIN_CYCLES;
    endif;
    request := oldest;
''',
     '''    if train_wait > 0 then
      train_wait := train_wait - 1;
      if train_wait = 0 then
        request := oldest;
      endif;
    elsif oldest != NO_LOAD & request = NO_LOAD then
      train_wait := TRAIN_CYCLES;
    endif;
    if oldest = NO_LOAD then
      request := NO_LOAD;
    endif;
'''),
]

TWO_THREADS = [(re.compile(r"^(  THREADS *: *)1;", re.M), r"\g<1>2;")]
WALK = [(re.compile(r"^(  WALK_PROGRAMS *: *)false;", re.M), r"\g<1>true;")]

ALTERNATIVES = {
    "stale_marks_off":        STALE_MARKS_OFF,
    "mark_late":              MARK_LATE,
    "exempt_always":          EXEMPT_ALWAYS,
    "no_filter":              NO_FILTER,
    "no_precommit_search":    NO_PRECOMMIT_SEARCH,
    "no_coherence":           NO_COHERENCE + TWO_THREADS,
    "row_beats_clear":        ROW_BEATS_CLEAR + COVERS_OFF,
    "report_ignores_marks":   REPORT_IGNORES_MARKS,
    "coherence_at_ack":       COHERENCE_AT_ACK + TWO_THREADS,
    "walk_mark_any":          WALK_MARK_ANY + WALK,
    "walk_exempt_fp":         WALK_EXEMPT_FP + WALK,
    "request_after_training": REQUEST_AFTER_TRAINING,
}


def main():
    name, source, output = sys.argv[1:4]
    text = open(source).read()
    for change in ALTERNATIVES[name]:
        old, new = change[:2]
        if isinstance(old, str):
            if text.count(old) != 1:
                sys.exit("%s: anchor not found once in %s: %r" % (name, source, old[:60]))
            text = text.replace(old, new)
        else:
            text, count = old.subn(new, text)
            if count == 0 or (count > 1 and change[2:] != ("every",)):
                sys.exit("%s: pattern not found once in %s" % (name, source))
    open(output, "w").write(text)


if __name__ == "__main__":
    main()
