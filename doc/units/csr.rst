.. ============================================================================
.. csr.rst : registers, counters, timers and rule DMA
.. ============================================================================

el_csr: registers and rule DMA
==============================

1. Design
---------

el_csr is the APB4 slave. Every transfer takes one wait state: the access
cycle registers the read data and the next cycle completes. The register
map is generated from ``sw/el_regs.csv``, and the state encodings and DMA
sizes of the unit are in ``el_csr_defs.vh``. Writes merge the enabled bytes
into the current value and mask the bits the register does not hold.

It also holds the tick divider and the tick counter, the initialization
sequence (ENABLE starts the signature clear in el_ftbl and the stack build
in el_rsm, and READY follows when both report done), the quiesce control,
the error and interrupt status, and the live-flow count of each generation
slot. A slot is live for the rule DMA and for el_disp (``gen_live``) while
its count is not zero or el_tcp reports a range of it still queued for
el_disp (``tcp_gen_queued``). GEN_FLOWS reads the count alone.

ERR_STATUS, ERR_ADDR_CLIENT and the AXI_ERROR record are driven by the error
report of el_axi_arb, and AXI_ERRORS is counted at the top level. The client
is recorded when no status bit remains set after the write of the same cycle.
An error waiting for the event port is kept in one flag with its client, so a
RULE_LOADED record and an error in the same cycle both get a record. Errors
of client 2 (the event ring) write no record.

2. Counters
-----------

The 32 counters are 64-bit flops. Each takes a 2-bit increment per cycle,
or a byte count for RX_BYTES, TX_BYTES and SCAN_BYTES. The low 32 bits add
in one cycle and the carry enters the high half one cycle later, which keeps
every adder at 32 bits. A read of the low word captures the high word plus
the carry in flight, so the pair read is exact.

3. Rule DMA
-----------

A load reads the generation header and checks its magic number, version,
DFA count, base alignment and size. The rule count must lie between 1 and
4,096, and the action count must equal the rule count plus 63, shifted right
by six (the ceiling of rules over 64). The load then refuses a rule-word
range that overlaps the current generation. A refused header ends the load
with ERROR before any word reaches el_dfa or el_act. It then waits for a free slot: an
empty slot, or the other slot once it is neither live nor busy in el_disp
(interface specification, section 6.2), or in replace mode once the other
slot's jobs have drained (gen_drain holds its ranges meanwhile). The body is read in bursts of up to 16 beats, never across
4 KiB, with a 32-word buffer and credits so that no more data is requested
than the buffer holds. DFA header words go to el_dfa, action words to
el_act and rule words to el_dfa at base plus offset. At the end the slot
becomes current and a RULE_LOADED event is written. Every beat carries its
response into the read buffer; a header beat with an error fails the header
check, and a body beat with an error marks the load bad, so the load drains
its bursts and ends with ERROR without making the slot valid. RULE_STATUS.BUSY
reads as set until the cycle after DONE or ERROR is written.

4. Verification
---------------

``make test-csr-regs`` checks reset values, byte strobes, alignment masks,
read-only and unused offsets, the init and quiesce sequence, counter sums
and the byte counters, the event and error interrupts with write-one-to-
clear, and a rule load of a compiler image from a DRAM model with random
back-pressure, comparing every word delivered to el_dfa and el_act with the
image. An overlapping second load and a bad magic number must be refused.

``make test-csr-axi-err`` injects error reports and read errors: the first
client is held in ERR_ADDR_CLIENT until ERR_STATUS is cleared, an error of
the ring writes no record, and loads with a read error in a rule word, in the
generation header and in a DFA header of a second generation end with ERROR,
no RULE_LOADED record and no change of the current generation, while the
same loads without the error succeed and deliver every word.

``make test-csr-header`` starts loads whose generation header carries an
action count one above and one below the ceiling of rules over 64, a rule
count that needs one more action word than the header gives, no rules, and
4,097 rules, with no slot in use and with both slots in use. Each must end
with ERROR, with no word written to el_dfa or el_act, no RULE_LOADED record
and the slots unchanged. The compiler image, and the same image with the
largest rule count its action words hold, must load.

``make test-csr-queued`` fills both slots and starts a third load while
``tcp_gen_queued`` reports a range of the older slot and no flow is counted.
The load must still be BUSY after 30,000 cycles, far longer than a load
takes, with the current slot unchanged, and must go into the older slot once
the range is reported gone. A copy of el_csr whose ``gen_live`` ignores
``tcp_gen_queued`` fails it.
