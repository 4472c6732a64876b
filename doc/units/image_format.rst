.. ============================================================================
.. image_format.rst : rule image format and rule compiler
.. ============================================================================

Rule image format
=================

1. Design
---------

A rule set is compiled into up to four DFAs. Each DFA is stored as a delta
finite automaton (dFA) with char-state compression, as described in "Fast
packet processing on high-performance architectures", sections 2.1.2 (Delta
Finite Automaton), 2.1.4 (Compressing char-state pairs) and 2.1.5 (dFA with
C-S). An engine keeps the current state's full transition set, 256 entries of
8 bits, in registers. On every byte it follows the entry for the byte to the
next state's record and patches the set with the pairs the record carries.
The localparams for every field below are in ``rtl/include/el_img_defs.vh``.

A state is named by a character and an 8-bit index. The characters form 16
groups (group = ``char[7:4]``), and each group has a region of up to 256
indirection entries. Entry ``b`` of the live set holds the index of the next
state within region ``b[7:4]``, so the next state's indirection entry is the
word at ``region_base[b[7:4]] + set[b]``. A state that is entered through
characters of several groups has one indirection entry in each of those
groups. All entries of one state carry the same header and inline pairs and
share the same overflow, resume and match words.

Each state stores one of two lists of pairs. Its predecessor list has a
pair for character ``c`` exactly when some predecessor ``p`` of ``t`` (a state
with a transition into ``t``) has ``next(p, c) != next(t, c)``, so patching
the full set of any predecessor with it gives the full set of ``t``. Its root
list has a pair for every character ``c`` with ``next(t, c) != next(root, c)``,
so patching the root set with it gives the full set of ``t``. A pair holds
the character and the index of ``next(t, c)`` in region ``c[7:4]``, and pairs
are sorted by character.

The compiler stores the list that needs fewer rule-memory words (section 3),
the predecessor list on a tie, and marks a state that stores its root list
with the ROOT flag. A state entered from many predecessors, such as the
state after the first byte of many signatures, has a predecessor list close
to 256 pairs and a root list of a few pairs. A list that covers all 256
characters is stored as a full record.

2. Rule memory
--------------

The rule memory holds 16,384 words of 256 bits in 64 single-port banks of 256
rows. Words are interleaved over the banks as shown in the table below.

============== ========== ==========================================
Field          Bits       Meaning
============== ========== ==========================================
bank           addr[5:0]  one of 64 banks
row            addr[13:6] row within the bank
============== ========== ==========================================

Every region base is a multiple of 64, so the bank of an indirection entry is
the low six bits of its index. A generation image occupies one contiguous
range of the rule memory that starts at a multiple of 64 words, and every
address inside the image is an absolute 14-bit rule-memory address.

A saved state (flow context, stream-state table) is the 14-bit address of any
one of the state's indirection entries, zero-extended to ``EL_STATE_W``.

3. Indirection entry
--------------------

An indirection entry is one word: a 64-bit header and 12 inline pairs. The
header fields are listed in the following table.

============ ========= =====================================================
Field        Bits      Meaning
============ ========= =====================================================
accept       0         the state has a match list
pairs        9:1       total pair count, 0 to 256
match        23:10     match-list address (0 when accept is 0)
more         37:24     address of the first overflow word (0 when pairs <= 12)
resume       51:38     resume-list address, or first entry when count is 0
resume count 60:52     pairs in the resume list, 0 to 256
root         61        the pairs are the root list (ROOT flag)
full         62        full record, ``pairs`` is 256 and there are no inline
                       pairs
reserved     63        zero
============ ========= =====================================================

Inline pair ``k`` (0 to 11) occupies bits ``[64+16k+15 : 64+16k]``. A pair is
``{character[15:8], index[7:0]}``. Pairs 12 and up are held in overflow words
at consecutive addresses from ``more``. Overflow word ``j`` holds pairs
``12+16j`` to ``27+16j``, pair ``k`` of the word at bits ``[16k+15:16k]``. Pair
slots beyond the count are zero and must not be applied, because a zero slot
is a valid pair (character 0, index 0).

An engine that enters state ``t`` through byte ``b`` reads the entry. When
ROOT is set it first returns its set to the root set, and then it applies
all ``pairs`` pairs, reading ``ceil((pairs - 12) / 16)`` overflow words when
``pairs`` is above 12. When ``full`` is set it reads 8 full words from
``more`` instead, word ``w`` holding set entries ``32w`` to ``32w+31`` with
entry ``b`` at bits ``[8(b%32)+7 : 8(b%32)]``, and replaces its whole set. It
reports the match list when ``accept`` is set. Because the pairs are exact
differences, the order in which they are applied within one state is free.
A record therefore takes ``1 + ceil((n - 12) / 16)`` words for ``n`` pairs
below 256 and 9 words for a full record, and the compiler compares these
counts when it chooses the list.

The ``resume`` field is unique to its state. A state without resume pairs
carries the address of its own first indirection entry (the entry in its
lowest group) instead, which no other state can carry. The field therefore
also serves as the identity of the state, and the identity of the root state
equals the root entry of the DFA header.

4. Root set, resume list and match list
---------------------------------------

The root (start) state's full set is stored in 8 consecutive words with the
full-word layout. The engines do not read these words during a scan. When
the rule load writes them, each engine also copies them into its own root
store, so a job with its restart bit set, a resume and a ROOT entry each
return the set to the root set in one cycle without a rule-memory read. The
DFA headers of a generation must be loaded before its rule words, as the
rule-image DMA does, so that the engines know which rule words are root-set
words.

The resume list of a state is its root list, in words of 16 pairs at
consecutive addresses with the overflow word layout. To resume a saved state
an engine returns its set to the root set, reads the saved entry, and
applies the ``resume count`` pairs of its resume list. The inline, overflow
and full words of the entry are not applied on resume. The root state's
resume count is 0.

A match list is one or more consecutive words of 16 entries of 16 bits. Entry
``k`` sits at bits ``[16k+15:16k]`` and holds the rule id in bits 11:0 and the
last flag in bit 15. Bits 14:12 are zero. The list ends at the first entry
with the last flag set. Rule ids are sorted ascending, and states with equal
rule sets share one list.

5. Placement
------------

The compiler places records so that engines working in the same part of a
DFA meet in as few banks as possible. The rules it follows are:

* Each group's region has ``64 * ceil(n / 64)`` words for ``n`` entries, so
  every region base is a multiple of 64. Every group has at least one entry,
  because every state has a transition on every byte.
* Indices are chosen bank by bank rather than in order. The entries that the
  root state leads to (the root state's own entries and those of its
  successors, for every group) are placed first, each in the bank used least
  by that set so far, so that engines in the root state spread over up to 64
  banks.
* The hot placement of DFA ``d`` in an image compiled for generation slot
  ``g`` starts at bank ``(16d + 8g) mod 64`` and goes on in the banks after
  it. The entry that byte 0 leads to from the root state is placed first, so
  it sits exactly in that bank. Engines in the start states of different
  DFAs, or of one DFA in two resident generations, therefore begin in
  different banks instead of all meeting in bank 0.
* The entries of one state in different groups are placed in different banks
  where the region has room.
* Overflow, resume, match and root-set words fill the free words of the
  regions first and then follow the last region. Each list is a run of
  consecutive addresses, so its words fall in consecutive banks.

Engines that ask for the same word in the same cycle (for example several
engines looping in the root state on bytes of one group) all name one entry.
If the arbiter grants every request for one word in a cycle and broadcasts
the data, such requests cost one bank cycle. The image does not depend on
this option.

6. Engine options
-----------------

The image supports two shortcuts that an engine may take without changing
the result. Both are exact because the live set always equals the full set
of the current state.

* Self loop. When the entry read carries the same ``resume`` field (state
  identity) as the current state, the set is already correct and neither
  the ROOT return nor the pairs need to be applied.
* Held entry. When the next lookup names the entry word that the context
  read last, the state loops on itself through the same entry, and the held
  header can stand in for the word without a rule-memory read.

The compiler prints, for every DFA, the number of states, the mean and
largest stored list, the mean and largest record in words, and the
rule-memory reads per byte that its image scanner counts with both shortcuts
on 16 KiB of uniformly random bytes. The next table gives these figures for
the committed rule sets.

================================ ======== ========== =========== ==============
Rule set, DFAs                   states   mean pairs mean words  reads per byte
================================ ======== ========== =========== ==============
throughput.rules, 1              1,845    4.40       1.042       0.949
throughput.rules, 4 (per DFA)    573-634  3.3-4.0    1.03-1.05   0.943-0.945
basic.rules, 4 (per DFA)         17-91    3.4-112    1.00-4.43   0.93-1.03
================================ ======== ========== =========== ==============

The figures are also written to ``summary.json`` with every compiled image.

7. Generation image
-------------------

A generation image is what the rule-image DMA loads from DRAM. It is a
sequence of 256-bit words in the order given by the following table.

============================= ===================================================
Words                         Contents
============================= ===================================================
0                             generation header
1 to D                        one DFA header per DFA (D = number of DFAs)
D+1 to D+A                    action table (A words)
D+A+1 to D+A+W                rule-memory words, copied to base to base+W-1
============================= ===================================================

The generation header fields are listed in the next table. All other bits
are zero.

=============== ========== =====================================================
Field           Bits       Meaning
=============== ========== =====================================================
magic           31:0       32'h454C5249
version         39:32      1
dfas            42:40      number of DFAs D, 1 to 4
rules           60:48      rule count, one more than the highest rule id
base            77:64      rule-memory base address, a multiple of 64
words           94:80      rule-memory word count W, 1 to 16,384
actions         102:96     action word count A = ceil(rules / 64)
=============== ========== =====================================================

A DFA header word holds the fields in the next table.

=============== ========== =====================================================
Field           Bits       Meaning
=============== ========== =====================================================
region g        14g+13:14g base address of the region of group g (g = 0 to 15)
root set        237:224    address of the first of the 8 root-set words
root entry      251:238    address of an indirection entry of the root state
reserved        255:252    zero
=============== ========== =====================================================

The root entry is the root state's first indirection entry and is the state
to save for a stream that has not yet consumed a byte. The action of rule ``r`` is held in action word ``r / 64`` at bits
``[4(r%64)+3 : 4(r%64)]``, with the codes 0 (report), 1 (drop packet) and 2
(block flow). Rule ids without a rule have action 0 and never match.

8. Rule compiler
----------------

The rule compiler (``dv/rulec/rulec.py``) reads a rule file and writes the
generation image, the uncompressed DFAs and a summary. It uses the Python
standard library only and is run as follows.

.. code-block:: sh

   python3 dv/rulec/rulec.py RULES --out FOLDER [--dfas D] [--base B] [--gen G]

The base ``B`` is the rule-memory word address of the image and must be a
multiple of 64 (0 by default). ``G`` is the generation slot the image is
meant for, 0 or 1 (0 by default). It selects only the start banks of the hot
placement, so an image compiled for one slot also runs correctly in the
other. ``make rulec-images`` compiles the committed
rule sets into ``build/rulec``.

8.1 Rule files
~~~~~~~~~~~~~~

A rule file has one rule per line: the rule id (0 to 4095), the action
(``report``, ``drop`` or ``block``) and the regular expression, separated by
single spaces. The regular expression is the rest of the line and may contain
spaces. Blank lines and lines starting with ``#`` are ignored. Rule ids are
unique.

8.2 Regular expressions
~~~~~~~~~~~~~~~~~~~~~~~

The expressions are byte-oriented and form a subset of Python's ``re`` syntax
with the same meaning (bytes patterns with ``re.DOTALL``). The supported
elements are listed in the following table.

======================== =====================================================
Element                  Meaning
======================== =====================================================
``a``                    literal byte
``\n \r \t \f \v \0``    control characters
``\xHH``                 byte by value
``\.`` and similar       escaped metacharacter
``\d \w \s \D \W \S``    ASCII digit, word and space classes
``[a-z0-9_]``            class with ranges, escapes allowed inside
``[^...]``               negated class
``.``                    any byte
``*  +  ?``              zero or more, one or more, optional
``{m} {m,n} {m,}``       bounded repeat, m and n up to 255
``( ) (?: )  |``         grouping and alternation
``^``                    start anchor, first character of the expression only
======================== =====================================================

An expression that can match the empty string is refused, because it would
match at every offset.

8.3 Match semantics
~~~~~~~~~~~~~~~~~~~

A scan stream is the sequence of bytes of one direction of one flow, with
offsets counted from 0. Rule ``r`` matches at offset ``e`` when some substring
that ends at byte ``e`` matches its expression. For an anchored rule (``^``)
the substring must also start at offset 0. Every offset at which a rule
matches is reported once for that rule, however many substrings end there.
Leftmost or longest preference does not apply.

A stream that restarts (restart bit) begins again at offset 0 for anchored
rules.

8.4 DFA assignment
~~~~~~~~~~~~~~~~~~

With ``--dfas D`` the rule with id ``r`` goes to DFA ``r mod D``. Each DFA is
built from its rules by Thompson construction, subset construction over the
byte alphabet and minimization, and is then compressed. An unanchored rule is
matched by a self-loop on every byte at the NFA start.

8.5 Outputs
~~~~~~~~~~~

The compiler writes the files listed in the next table into its output
folder. Every hex file has one value per line, most significant digit first,
and can be read with ``$readmemh``.

======================== =====================================================
File                     Contents
======================== =====================================================
``image.hex``            generation image, one 256-bit word (64 digits) a line
``dfaN_next.hex``        next state, line ``s*256 + c``, 16 bits
``dfaN_state.hex``       per state: ``{accept, count[14:0], offset[15:0]}``
``dfaN_match.hex``       match-list rule ids, 12 bits, indexed by offset
``dfaN_entry.hex``       per state: address of its first indirection entry
``actions.hex``          action code per rule id, 4 bits
``samples.hex``          one matching string per rule for testbench payloads:
                         length in byte 0 and the string from byte 1, at most
                         31 bytes, 64 digits a line
``summary.json``         rules, DFA assignment, states, regions, word counts
======================== =====================================================

State 0 is the root state of every DFA. The match entries of state ``s`` are
lines ``offset`` to ``offset + count - 1`` of the match file. A DFA without
any match still has one line (zero) in its match file, so that ``$readmemh``
finds data.

8.6 Errors
~~~~~~~~~~

The compiler stops with a message and exit status 1 when a rule cannot be
parsed, matches the empty string, or has a duplicate or out-of-range id, when
a group is entered into more than 256 states, when a DFA exceeds 65,536
states, when the image does not fit between its base and the end of the
rule memory, and when the generation slot is not 0 or 1.

9. Verification
---------------

``make test-rulec`` runs ``dv/rulec/test_rulec.py`` and then compiles the
committed rule sets. The checks are listed in the following table. Any
mismatch prints a line starting with ``MISMATCH`` and makes the test fail.

=============================== ==============================================
Check                           Method
=============================== ==============================================
DFA against Python ``re``       every (offset, rule) of the DFA scan equals the
                                offsets at which ``re`` finds a match ending
                                there, for ``basic.rules`` with 1, 2 and 4
                                DFAs, 60 random rule sets of 3 to 8 rules and
                                every tenth rule of ``throughput.rules``, on
                                random and text inputs
Image structure                 for every state and every one of its entries,
                                resume gives the DFA row; for every state and
                                every entry it leads to, the patched set gives
                                the target row and the match list its rules;
                                every state stores the list with fewer words
Image scan                      the image scanner (no shortcut, self loop, self
                                loop and held entry)
                                matches the DFA scan byte by byte on inputs cut
                                into jobs, with random save and resume of the
                                state and random restarts
Hot placement rotation          for ``basic.rules`` in 4 DFAs, compiled for
                                slot 0 at base 0 and slot 1 at base 4096, the
                                word that byte 0 reads from the root set is
                                in bank ``(16d + 8g) mod 64``, the eight start
                                banks differ, and the image structure check
                                passes
Errors                          malformed, empty-matching and duplicate rules,
                                a region above 256 entries, a base that is not
                                aligned, a rule-memory overflow and generation
                                slot 2 are refused
=============================== ==============================================

The image scanner (``dv/rulec/simulator.py``) reads only the generation image
words and decodes every field as the hardware does. ``throughput.rules`` is
generated by ``dv/rulec/make_rules.py`` with the seed stated in the file. It
has 256 rules built from 32 protocol-like prefixes and random tails.
Compiled into one DFA it has 1,845 states and takes 4,153 rule-memory words,
so two generations fit. Compiled into four DFAs it takes 5,420 words.
