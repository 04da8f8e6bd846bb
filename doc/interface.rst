Larawag-IFU interface specification
===================================

Larawag-IFU is the instruction fetch unit of one RV64GC hart. It predicts fetch blocks,
fetches and decodes them, and hands up to eight micro-ops per cycle to rename. This note
specifies what is seen at the ports of ``lfe_top`` and at the register port, fully enough to
verify from. Widths and encodings are named by their ``LFE_*`` macros in ``rtl/lfe_defs.vh``,
and the values of the encodings are listed under `Encodings`_.
How the RTL meets this is described in *Larawag-IFU microarchitecture*.

Clock and reset
---------------

There is one clock, ``clk``, and one reset domain. ``rst_n`` is a synchronous active-low reset
of the whole block, and one cycle with ``rst_n`` low resets all of it. The L2 read port, the
page walker and the back end share this reset, because a fill or walk response in flight across
a reset would otherwise be matched with a new request carrying the same ID.

While ``rst_n`` is low:

* every ready output is low and every valid output is low, including ``m_axi_rready``,
  ``m_uop_valid`` and ``m_reg_rvalid``;
* every valid input is ignored (``s_redirect_valid``, ``s_commit_valid``,
  ``s_ptw_resp_valid``, ``m_axi_rvalid``).

Reset clears the FTQ, the fetch pipeline, the micro-op queue, every valid bit (I-cache, ITLB,
micro-BTB, main BTB, ITT, trace cache), TAGE's useful bits, the fill buffers, the trace fill
unit and its write queue, the walker state, the history ring and pointer, the return stack, the
control register and the counters. SRAM contents are not cleared. They are never used before
they are written, except TAGE's counters and tags, which can give any direction until their
rows are written, and a direction only affects performance. In the first cycle after reset every ready output may be high and every input is
sampled normally. The front end stays idle until the first redirect, which must name no entry
(``s_redirect_ftq_valid = 0``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 6 12 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, synchronous active-low reset
   * - ``hart_id``
     - in
     - 16
     - static strap, readable in ``HART_ID``
   * - ``s_redirect_valid``
     - in
     - 1
     - one redirect in this cycle
   * - ``s_redirect_kind``
     - in
     - 2
     - ``LFE_RDR_BRANCH``, ``LFE_RDR_AFTER`` or ``LFE_RDR_AT``
   * - ``s_redirect_ftq_valid``
     - in
     - 1
     - the redirect names an FTQ entry and slot
   * - ``s_redirect_ftq_idx``
     - in
     - 6
     - FTQ index of the redirecting micro-op
   * - ``s_redirect_slot``
     - in
     - 4
     - slot of the redirecting micro-op
   * - ``s_redirect_pc``
     - in
     - 64
     - PC of the redirecting instruction
   * - ``s_redirect_rvc``
     - in
     - 1
     - the redirecting instruction is 16 bits long
   * - ``s_redirect_xfer``
     - in
     - 3
     - its transfer kind (``LFE_XFER_*``), ``NONE`` for a non-transfer
   * - ``s_redirect_taken``
     - in
     - 1
     - resolved direction (Branch and After), 0 for a non-transfer
   * - ``s_redirect_target``
     - in
     - 64
     - PC from which fetch restarts
   * - ``s_commit_valid``
     - in
     - 1
     - the oldest uncommitted FTQ entry retires
   * - ``s_commit_ftq_idx``
     - in
     - 6
     - its index
   * - ``s_commit_second``
     - in
     - 1
     - the entry after it retires in the same cycle (only with ``s_commit_valid``)
   * - ``s_ctx_priv``
     - in
     - 2
     - privilege of the code after the next redirect (0 U, 1 S, 3 M)
   * - ``s_ctx_satp``
     - in
     - 64
     - satp of the code after the next redirect
   * - ``s_fencei_valid``, ``s_fencei_ready``
     - in, out
     - 1
     - fence.i
   * - ``s_sfence_valid``, ``s_sfence_ready``
     - in, out
     - 1
     - sfence.vma
   * - ``s_sfence_addr_valid``, ``s_sfence_addr``
     - in
     - 1, 64
     - address operand (rs1 not x0)
   * - ``s_sfence_asid_valid``, ``s_sfence_asid``
     - in
     - 1, 16
     - ASID operand (rs2 not x0)
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - AXI4 read address handshake
   * - ``m_axi_arid``
     - out
     - 2
     - fill buffer number
   * - ``m_axi_araddr``
     - out
     - 48
     - PA of the needed 32-byte half of the line
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 8, 3, 2
     - always 1, 5 (32 bytes), 2 (WRAP)
   * - ``m_axi_arcache``, ``m_axi_arprot``
     - out
     - 4, 3
     - ``4'b0010``, and ``{1, 1, p}`` (instruction, non-secure), where ``p`` is 0 for a fill
       made while fetch runs in U-mode and 1 otherwise
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - AXI4 read data handshake, ready high outside reset
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 2, 256, 2, 1
     - read data beat
   * - ``s_inval_valid``, ``s_inval_ready``
     - in, out
     - 1
     - L2 invalidation of one line
   * - ``s_inval_addr``
     - in
     - 48
     - PA of the line (bits 5:0 ignored)
   * - ``m_ptw_req_valid``, ``m_ptw_req_ready``
     - out, in
     - 1
     - walk request
   * - ``m_ptw_req_vpn``
     - out
     - 36
     - VA[47:12] (Sv39 uses bits 26:0)
   * - ``m_ptw_req_mode``, ``m_ptw_req_root_ppn``, ``m_ptw_req_asid``
     - out
     - 4, 44, 16
     - satp fields of the walk
   * - ``s_ptw_resp_valid``
     - in
     - 1
     - walk response, always accepted outside reset
   * - ``s_ptw_resp_pte``, ``s_ptw_resp_level``, ``s_ptw_resp_status``
     - in
     - 64, 2, 2
     - leaf PTE, its level (``LFE_LVL_*``), status (``LFE_PTW_*``)
   * - ``m_uop_valid``
     - out
     - 8
     - lane valid mask, packed from lane 0
   * - ``m_uop_ready``
     - in
     - 1
     - rename takes every valid lane
   * - ``m_uop_<field>``
     - out
     - 8 x field
     - one field of the eight lanes, lane ``i`` at bits ``[i*W +: W]``
   * - ``s_reg_valid``, ``s_reg_ready``
     - in, out
     - 1
     - register request
   * - ``s_reg_write``, ``s_reg_addr``, ``s_reg_wdata``
     - in
     - 1, 8, 64
     - request fields
   * - ``m_reg_rvalid``, ``m_reg_rdata``
     - out
     - 1, 64
     - response, one cycle after the request is accepted

Encodings
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Values
   * - ``s_redirect_kind``
     - Branch 0, After 1, At 2
   * - ``xfer``, ``s_redirect_xfer``
     - ``NONE`` 0, ``COND`` 1, ``JAL`` 2, ``CALL`` 3, ``JALR`` 4, ``ICALL`` 5, ``RET`` 6,
       ``CORET`` 7
   * - ``exc``
     - ``NONE`` 0, ``ACCESS`` 1, ``PAGE`` 2, ``ILLEGAL`` 3
   * - ``fu``
     - ``ALU`` 0, ``BRANCH`` 1, ``JUMP`` 2, ``MUL`` 3, ``DIV`` 4, ``LOAD`` 5, ``STORE`` 6,
       ``AMO`` 7, ``FPU`` 8, ``FDIV`` 9, ``FLOAD`` 10, ``FSTORE`` 11, ``CSR`` 12, ``FENCE`` 13,
       ``SYSTEM`` 14, ``NONE`` 15
   * - bits of ``reg_valid`` and ``reg_fp``
     - ``RD`` 0, ``RS1`` 1, ``RS2`` 2, ``RS3`` 3
   * - ``s_ptw_resp_level``
     - 4 KB 0, 2 MB 1, 1 GB 2, 512 GB 3
   * - ``s_ptw_resp_status``
     - OK 0, page fault 1, access fault 2

Micro-op output
---------------

A transfer happens at every rising edge where ``m_uop_valid[0]`` and ``m_uop_ready`` are both
high, and it moves every valid lane at once. Lanes are in program order from lane 0, and the
valid mask is always of the form ``0...01...1``. While a group is valid and not taken, the mask
and every field stay unchanged. The back end may hold ``m_uop_ready`` low for any number of
cycles. A transfer in a cycle in which ``s_redirect_valid`` is high is void: the back end drops
those micro-ops, which are younger than the redirect point.

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - Field
     - Width
     - Meaning
   * - ``pc``
     - 64
     - address of the instruction's first byte
   * - ``ftq_idx``
     - 6
     - FTQ entry (fetch block) that holds it
   * - ``slot``
     - 4
     - position in the block, from 0, increasing by one per instruction
   * - ``instr``
     - 32
     - the instruction expanded to its 32-bit encoding; for an illegal compressed
       instruction the raw 16 bits zero-extended; 0 with a fetch fault
   * - ``rvc``
     - 1
     - the instruction is 16 bits long (0 with a fetch fault)
   * - ``pred_taken``
     - 1
     - the front end follows a taken transfer after this instruction
   * - ``pred_target``
     - 64
     - the PC that the front end delivers after this instruction: the predicted target when
       ``pred_taken``, else ``pc + 2`` or ``pc + 4``
   * - ``exc``
     - 2
     - ``LFE_EXC_NONE``, ``ACCESS``, ``PAGE`` or ``ILLEGAL``
   * - ``exc_upper``
     - 1
     - the fetch fault belongs to the second half of a 32-bit instruction that straddles a
       32-byte boundary, such as a page or a line (fault address ``pc + 2``)
   * - ``fu``
     - 4
     - functional-unit class (``LFE_FU_*``)
   * - ``rd``, ``rs1``, ``rs2``, ``rs3``
     - 5 each
     - ``instr[11:7]``, ``[19:15]``, ``[24:20]``, ``[31:27]``, whatever their use
   * - ``reg_valid``
     - 4
     - bit ``LFE_REG_RD``, ``RS1``, ``RS2``, ``RS3``: the operand is written or read
   * - ``reg_fp``
     - 4
     - same bits: the operand is a floating-point register
   * - ``imm``
     - 32
     - immediate, see the decoded-field table
   * - ``xfer``
     - 3
     - transfer kind (``LFE_XFER_*``)

A micro-op with a fetch fault (``ACCESS`` or ``PAGE``) has ``instr``, ``rvc``, ``rd`` to
``rs3``, ``reg_valid``, ``reg_fp``, ``imm`` and ``xfer`` all zero and ``fu = NONE``. It is the
last micro-op of its block. A fault on the first byte of an instruction gives ``exc_upper =
0``. An ``ILLEGAL`` micro-op has ``fu = NONE`` and every decoded field zero, and keeps ``instr``
and ``rvc``. ``pred_taken`` and ``pred_target`` are valid on every micro-op. A faulting micro-op
has ``pred_taken = 0``, and ``pred_target`` is ``pc`` for a fault on the first byte and
``pc + 4`` for a fault with ``exc_upper`` set. The front end fetches nothing more after a fault
until the next redirect.

Every correct-path micro-op's ``pred_target`` is the PC of the next micro-op the front end
delivers, unless a redirect intervenes. The back end uses that to detect mispredictions.

Decoded fields
~~~~~~~~~~~~~~

Decoding covers RV64 I, M, A, F, D and C, Zicsr, Zifencei, and ``ecall``, ``ebreak``,
``mret``, ``sret``, ``wfi`` and ``sfence.vma``. A compressed instruction is decoded as its
32-bit expansion from *The RISC-V Instruction Set Manual, Volume I*, chapter "C" Standard
Extension. HINT encodings are legal and expand normally; reserved compressed encodings
(including ``0x0000``, ``c.addi4spn`` with zero immediate, ``c.lui`` and ``c.addi16sp`` with
zero immediate, ``c.lwsp``/``c.ldsp`` with ``rd = 0``, ``c.jr`` with ``rs1 = 0``,
``c.addiw`` with ``rd = 0``) are illegal. Every 32-bit encoding that the table below does not
list is illegal. The floating-point rounding mode is not checked.

``rd`` is marked valid when the instruction writes it, except that an integer ``rd`` of ``x0``
is never valid. A source is valid when the instruction reads it, ``x0`` included. Immediates
are sign-extended to 32 bits: I ``instr[31:20]``, S, B (byte offset), U (``instr[31:12] <<
12``), J (byte offset).

.. list-table::
   :header-rows: 1
   :widths: 34 10 14 14 28

   * - Instructions
     - ``fu``
     - Destination
     - Sources
     - ``imm``, ``xfer``
   * - ``lui``, ``auipc``
     - ALU
     - rd
     -
     - U
   * - ``jal``
     - JUMP
     - rd
     -
     - J; ``CALL`` if rd is x1 or x5, else ``JAL``
   * - ``jalr``
     - JUMP
     - rd
     - rs1
     - I; link rules below
   * - ``beq`` ... ``bgeu``
     - BRANCH
     -
     - rs1, rs2
     - B; ``COND``
   * - integer loads (``lb`` ... ``ld``, ``lbu``, ``lhu``, ``lwu``)
     - LOAD
     - rd
     - rs1
     - I
   * - integer stores (``sb`` ... ``sd``)
     - STORE
     -
     - rs1, rs2
     - S
   * - OP-IMM and OP-IMM-32 (shifts with legal funct6/funct7 only)
     - ALU
     - rd
     - rs1
     - I (shift amounts included as encoded)
   * - OP and OP-32 with funct7 ``0000000``/``0100000``
     - ALU
     - rd
     - rs1, rs2
     - 0
   * - ``mul*``
     - MUL
     - rd
     - rs1, rs2
     - 0
   * - ``div*``, ``rem*``
     - DIV
     - rd
     - rs1, rs2
     - 0
   * - ``fence``, ``fence.i``
     - FENCE
     -
     -
     - I
   * - ``lr.w``, ``lr.d``
     - AMO
     - rd
     - rs1
     - 0
   * - ``sc.*``, ``amo*.w``, ``amo*.d``
     - AMO
     - rd
     - rs1, rs2
     - 0
   * - ``csrrw``, ``csrrs``, ``csrrc``
     - CSR
     - rd
     - rs1
     - ``{15'b0, instr[19:15], csr}``
   * - ``csrrwi``, ``csrrsi``, ``csrrci``
     - CSR
     - rd
     -
     - ``{15'b0, instr[19:15], csr}``
   * - ``ecall``, ``ebreak``, ``mret``, ``sret``, ``wfi``
     - SYSTEM
     -
     -
     - 0
   * - ``sfence.vma``
     - SYSTEM
     -
     - rs1, rs2
     - 0
   * - ``flw``, ``fld``
     - FLOAD
     - rd (fp)
     - rs1
     - I
   * - ``fsw``, ``fsd``
     - FSTORE
     -
     - rs1, rs2 (fp)
     - S
   * - ``fmadd``, ``fmsub``, ``fnmsub``, ``fnmadd`` (S, D)
     - FPU
     - rd (fp)
     - rs1, rs2, rs3 (fp)
     - 0
   * - ``fadd``, ``fsub``, ``fmul``, ``fsgnj*``, ``fmin``, ``fmax``, ``fcvt.s.d``,
       ``fcvt.d.s``
     - FPU
     - rd (fp)
     - rs1 (fp), rs2 (fp) where the format has it
     - 0
   * - ``fdiv``, ``fsqrt``
     - FDIV
     - rd (fp)
     - rs1 (fp), rs2 (fp) for ``fdiv``
     - 0
   * - ``feq``, ``flt``, ``fle``
     - FPU
     - rd
     - rs1 (fp), rs2 (fp)
     - 0
   * - ``fclass``, ``fmv.x.w``, ``fmv.x.d``, ``fcvt.{w,wu,l,lu}.{s,d}``
     - FPU
     - rd
     - rs1 (fp)
     - 0
   * - ``fmv.w.x``, ``fmv.d.x``, ``fcvt.{s,d}.{w,wu,l,lu}``
     - FPU
     - rd (fp)
     - rs1
     - 0

The link registers are x1 and x5. A ``jalr`` whose ``rd`` is a link and whose ``rs1`` is not
is ``ICALL``. One whose ``rs1`` is a link and whose ``rd`` is not is ``RET``. When both are
links, it is ``ICALL`` if they are the same register and ``CORET`` otherwise. With neither, it
is ``JALR``. Every other instruction has ``xfer = NONE``.

Redirect port
-------------

The redirect port has no ready and is sampled at every rising edge outside reset. A redirect
names the micro-op at which the correct path leaves the delivered one, by FTQ index and slot
(``s_redirect_ftq_valid = 1``), or it names nothing. A named micro-op must have been
transferred, and its entry must not have been committed before the cycle of the redirect. The
redirect carries the instruction's PC, length and transfer kind so that the history and return
stack can be repaired for a transfer that the predictors never saw.

========  ===================================================  ===============================
Kind      Use                                                  Named micro-op
========  ===================================================  ===============================
Branch    a control transfer resolved against its prediction   kept, with ``s_redirect_taken``
                                                               and ``s_redirect_target``
After     after fence.i, sfence.vma, CSR writes that change    kept, fetch restarts at the
          fetch, and ``mret``/``sret``                         target
At        exceptions, interrupts and replays                   squashed with everything younger
========  ===================================================  ===============================

The back end sends Branch for a transfer whose resolved next PC differs from ``pred_target``,
and also for one whose resolved direction differs from ``pred_taken`` even when the target equals
the fall-through address (a ``jr`` to the next instruction), because the history records the
direction. It also sends Branch with ``s_redirect_taken = 0`` for a non-transfer that the front
end predicted taken. Branch is never sent for any other instruction. A micro-op that a Branch
named may be named again by a later After or At while its entry is uncommitted.

After may also name a transfer, when fetch must restart behind it for another reason (a trap
taken after it, or a debug step). The transfer has then executed, so the back end gives its
kind and resolved direction as it would for a Branch, and the After is applied as a Branch of
the same instruction. Its return-stack action holds, and when it is taken its history pair is
appended with ``s_redirect_target`` as the next PC. Unlike a Branch, an After trains nothing.
An After at a non-transfer has ``s_redirect_xfer = NONE`` and ``s_redirect_taken = 0``. An At at
a transfer squashes it, so neither its action nor its pair is applied.

A redirect that names nothing drops every uncommitted FTQ entry and restores the history and the
return stack of the last committed entry, where the entries committed up to the cycle in which
the redirect is sampled count as committed. Its kind is ignored. The first block after it takes
the FTQ index after that of the last committed entry, or 0 after reset (indices count from 0 to
47 and wrap). It is used after reset, and by a back end that has discarded everything it
received, which then commits nothing until it has received micro-ops of the new path.

Every micro-op in the front end is younger than every micro-op it has delivered, so a redirect
removes all of them. From the cycle after the redirect is sampled, ``m_uop_valid`` is low until
the first micro-op of the new path, whose ``pc`` is ``s_redirect_target``. An At redirect at
slot 0 removes the named FTQ entry, which is then never committed, and its index is given to a
later block. A named entry that commits in the cycle of the redirect is not removed. It stays
committed and empty, and its index is not given to a later block. Every other named entry stays,
truncated after the named slot (Branch, After) or before it (At).

``s_ctx_priv`` and ``s_ctx_satp`` are sampled with every redirect and apply to every fetch
after it. A redirect that changes ``satp.MODE`` flushes the ITLB. A change of privilege, ASID
or root PPN needs no flush (entries are tagged with their ASID, and permission checks use the
current privilege), but software follows a root PPN change with ``sfence.vma`` as the
privileged specification requires. In M-mode, and whenever ``satp.MODE`` is Bare, there is no
translation, and a fetch from an address with any of bits 63 to 48 set is an access fault.

Redirect bound
~~~~~~~~~~~~~~

Cycles are counted from the edge at which the redirect is sampled to the edge at which the
first micro-op of the new path transfers, with ``m_uop_ready`` high throughout.

* With the target's translation in the ITLB and its 32-byte window in the I-cache, the first
  micro-op transfers within 8 cycles (the specification's limit for an I-cache hit).
* Each ITLB miss adds at most the walk latency plus 4 cycles, and each I-cache miss at most the
  fill latency plus 6 cycles. Both latencies count from the first cycle in which the request is
  valid, so walker and AR backpressure are included, to the response or the last beat.
* A first instruction that starts at window offset 30 and is 32 bits long adds at most one more
  window, so at most one more ITLB miss and one more I-cache miss, plus 10 cycles.

When the first block of the new path hits in the trace cache instead, and its first micro-op is
written from the trace cache (``u_obs.trace_wr``), that micro-op transfers within 5 cycles (the
specification's limit for a trace hit). A P1 override of that block does not delay it, and
neither do training, trace-line writes or I-cache installs, because the first lookup after a
redirect has priority, and the trace writer and installs are held off until the selected line
has been read (`L2 invalidate port`_).

A kill or clear of the selected line between its selection and the read (an invalidation that
hits one of its sources, fence.i, sfence.vma, or setting ``TC_DISABLE``) cannot be held off.
The read then fails, and fetch restarts the block through the I-cache with a name-mismatch
repair, whose block does no trace lookup. Each of the limits above then grows by 4 cycles, so
an ITLB and I-cache hit gives the first micro-op within 12 cycles. The testbench allows the 4
cycles whenever such an event is accepted between the redirect and the first micro-op. An
install is not such an event.

The bound holds when the FTQ is not full of entries older than the redirect point and the
walker and L2 answer within bounded time.

Requests held across the redirect
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every walk and read that the front end has in flight when a back-end redirect is sampled belongs
to the squashed path. No new request for a squashed block is made in the cycle of the redirect
or later, and a fill buffer whose read is not yet valid on AR is freed without a read. A request
that its port cannot withdraw still holds its resource, and the first block's own requests wait
for it. Each of the following terms is then added to the bound. They count from the edge at
which the redirect is sampled, and apply only to requests for pages and lines outside the first
block.

* A walk that is valid on the walker port or accepted and not yet answered at the redirect adds
  the cycles to its response.
* A read with ``ARVALID`` high at the redirect adds the cycles to its ``ARREADY``.
* When four reads are in flight at the redirect and none of them is for a line of the first
  block, the cycles to the first last beat among them are added, plus 3. A read is in flight
  from the first cycle in which its ``ARVALID`` is high up to and including the cycle of its
  last beat.

A walk or read in flight for a page or line of the first block serves that block, and its
latency already counts as the latency of the first block's own miss.

Commit port
-----------

``s_commit_valid`` retires the oldest uncommitted FTQ entry, and ``s_commit_ftq_idx`` must
name it. With ``s_commit_second`` also high, the next entry in FTQ order retires in the same
cycle, so up to two entries retire per cycle in order. ``s_commit_second`` is ignored while
``s_commit_valid`` is low, and both entries must be committable in that cycle by the rule below.
The back end commits an entry once every surviving micro-op of it has retired and no more can
come (a micro-op of a later entry has been transferred, or a redirect has truncated it).

A commit and a redirect in the same cycle are applied commit first, so the redirect may name
the entry that commits in that cycle. When two entries commit, the redirect may name the
second of them or a later entry, but never the first, because it would squash the second.
The FTQ holds 48 entries, and prediction stalls while it is full.

fence.i and sfence.vma
----------------------

Both ports are valid/ready. The back end holds valid and the operands until ready. A request
takes effect for every I-cache or ITLB lookup that starts after the cycle in which it is
accepted, and the back end follows each one with an After redirect at the instruction's slot,
in the same cycle as the acceptance or later. Micro-ops fetched before that are removed by the
redirect.

* fence.i clears every I-cache valid bit in one cycle and marks every fill in flight stale. A
  stale fill completes on AXI but is neither installed nor forwarded, and a later miss on the same
  line allocates a new buffer.
* sfence.vma follows the privileged specification. No address and no ASID removes every entry.
  An ASID alone removes the non-global entries of that ASID. An address alone removes every
  entry that maps the address, global ones included. Both remove the non-global entries of that
  ASID that map the address. An entry made from a Sv48 512 GB leaf maps every address with the
  same ``VA[47:39]``. A walk in flight that the request could cover is marked stale. Its response
  is dropped, and the next lookup walks again.

``s_fencei_ready`` and ``s_sfence_ready`` are high outside reset, except that
``s_fencei_ready`` is low in a cycle in which a fill is installed.

The ITLB's remaining rules, which a testbench can observe on the walker port:

* A walk is not started in a cycle with a redirect or an accepted sfence.vma, and the lookup
  retried in the next cycle starts it. ``m_ptw_req_valid`` rises in the cycle after the walk
  starts, so it may be high in a redirect cycle but never rises in the cycle after a redirect
  or an accepted sfence.vma.
* An sfence.vma with an address marks a walk in flight stale when the address and the walk agree
  on the bits of the largest page of the walk's mode (``VA[47:39]`` for Sv48, ``VA[38:30]`` for
  Sv39), because the leaf level is not known yet. A redirect that changes ``satp.MODE`` also
  marks it stale.
* A faulting walk response is held for the retried lookup with the same VPN, ASID and mode, and
  is cleared by any redirect or sfence.vma. A faulting response that arrives in a redirect or
  sfence.vma cycle is not held. A level-3 response to a Sv39 walk is a page fault.
* A new translation takes the lowest free entry, or else the entry named by a round-robin
  pointer that starts at entry 0 after reset. When two entries match (the page tables changed
  without sfence.vma), the lower index wins.

AXI4 read master
----------------

Each I-cache fill is one AXI4 read of the 64-byte line: ``ARLEN = 1``, ``ARSIZE = 5``,
``ARBURST = WRAP``, ``ARADDR`` the 32-byte-aligned PA of the needed half, so that the half
holding the fetch arrives first. ``ARID`` is the number of the fill buffer (0 to 3), and no ID
is reused before its last beat. ``ARVALID`` and the AR fields stay stable until ``ARREADY``.
Beats of different IDs may interleave in any order. ``RREADY`` is high in every cycle outside
reset, because every buffer owns its storage. ``RLAST`` must be set on the second beat of each
burst. A beat with ``RRESP`` of ``SLVERR`` or ``DECERR`` makes the whole fill an error. Nothing
is installed, and the instruction that waited for the line becomes an access fault, unless its
half arrived in an ``OKAY`` beat before the error beat and was forwarded.

There are four fill buffers. A miss on a line that a live fill already holds waits for that
fill, and the needed half is forwarded as soon as it arrives. A fill that ended in error answers
the next lookup of its line with an access fault and is then freed. It is also freed by a
redirect, or reused for a new miss when every buffer is busy (a wrong-path error that nobody
looks up again must not hold a buffer), in which case a later lookup of that line misses and
fetches it again. A back-end redirect frees every buffer whose read is not yet valid on AR,
demand and prefetch fills alike. A buffer allocated in the same cycle in which fence.i, or an
invalidation of its line, is accepted starts stale. A stale fill that ends in error is retired without an
answer.

The I-cache also reads lines ahead of fetch for blocks waiting in the FTQ (prefetch fills).
A prefetch fill uses the same buffers, IDs and burst as a demand fill, and the rules below hold
for both kinds together.

* No line is read twice at once. A second read of a line is issued only when every earlier
  read of it still in flight is stale. A demand miss on a line that a prefetch fill holds waits
  for that fill, as for any live fill.
* A prefetch fill is issued only while at least two buffers are free, so one buffer is always
  left for a demand miss.
* A prefetch fill is stale under exactly the rules of a demand fill (fence.i, or an
  invalidation of its line, accepted in or after its allocation cycle). A redirect does not
  cancel a prefetch fill whose read is valid on AR, which completes and installs.
* A prefetch fill that ends in error installs nothing and answers no lookup. Its buffer is freed
  after its last beat, and the next lookup of the line misses and issues a demand read.
* ``ARVALID`` is low in a cycle only when every buffer allocated in an earlier cycle has issued
  its read.

``PF_ISSUED`` counts the AR handshakes of prefetch fills. ``PF_USEFUL`` counts the first fetch
lookup that hits a line brought by a prefetch fill, whether the half was forwarded from the
buffer or read from the arrays after the install. Later hits on that line are not counted.

L2 invalidate port
------------------

``s_inval_valid``/``s_inval_ready`` carry the PA of one 64-byte line. ``s_inval_ready`` is low
in reset and in every cycle in which a completed fill waits to be installed, its install cycle
included, so that back-to-back invalidations cannot hold an install back forever.

Fetch restarts in a repair cycle: the cycle after a back-end redirect is sampled, and the
cycle in which a decode redirect or a failed trace read is applied. An install waits in these
cycles:

* the cycle in which an invalidation's probe result is used, because both need the one kill
  broadcast;
* the third and fourth cycles after the last repair, until fetch sends a request, so that the
  first request of the restart is never refused;
* the cycles in which the trace line selected for the first block of a restart waits for its
  read, from the cycle after the repair up to and including the cycle of the read, and at most
  eight cycles. When that block's trace lookup misses, only the two cycles after the repair
  are held. After a name-mismatch repair, whose block does no trace lookup, a line that the
  suppressed lookup selects is never read, so the wait lasts all eight cycles.

The last two waits give way in every repair cycle. An install in a repair cycle can kill the
trace line that the repair's own lookup would have found, and that lookup then leaves the line
out. While completed fills wait, installs therefore never stop for more than nine cycles in a
row (a probe cycle that takes a repair cycle, then eight cycles of trace-read wait). A fill that
waits behind another one can wait longer in all.

An accepted invalidation removes the line from the I-cache (every lookup that starts after the
cycle of acceptance misses the old bytes), marks a fill in flight for the same line stale, and
kills every trace line built from it. If the line is being filled, the fill ends with the line
invalid. An invalidation of a line that is not cached has no effect.

Page-walker port
----------------

A walk request carries the VPN, the translation mode, the root PPN and the ASID. At most one
walk is outstanding, and the request stays stable until ready. The walker answers each accepted
request with exactly one response, in a later cycle. The response gives the leaf PTE as read
from memory and its level, or a status of page fault (invalid or reserved PTE, non-leaf at the
last level, misaligned superpage) or access fault (PTE address outside memory). The front end
then checks, for the current privilege, that X is set, that U is set in U-mode and clear in
S-mode, that A is set (a page fault otherwise), and that the PA lies within 48 bits (an access
fault otherwise). A Sv48 512 GB leaf has level 3.

Registers
---------

The register port takes one request per accepted cycle. Every accepted request, read or write,
gets one response with ``m_reg_rvalid`` high in the next cycle, carrying the read data (zero for
a write). ``s_reg_ready`` is low in reset and may be high every cycle otherwise. Addresses are
byte offsets of 64-bit registers. The C header ``sw/lfe_regs.h`` and the ``LFE_REG_*`` macros give
the same map.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Offset
     - Name
     - Access
     - Meaning
   * - 0x00
     - ``CTRL``
     - RW
     - bit 0 ``TC_DISABLE``, the trace-cache chicken bit (reset 0); bit 1 ``PAIR_DISABLE``,
       which turns pairs and two-block delivery off (reset 0, so pairs are on after reset);
       other bits read 0
   * - 0x08
     - ``HART_ID``
     - RO
     - the ``hart_id`` strap
   * - 0x40
     - ``CYCLES``
     - RO
     - cycles since reset
   * - 0x48
     - ``UOPS``
     - RO
     - micro-ops transferred to rename, including those voided by a redirect in the same
       cycle
   * - 0x50
     - ``BLOCKS``
     - RO
     - FTQ entries taken by the fetch pipeline, window and trace blocks (up to two in a
       cycle)
   * - 0x58
     - ``REDIRECTS``
     - RO
     - redirects sampled on the redirect port
   * - 0x60
     - ``DREDIRECTS``
     - RO
     - decode redirects raised by predecode
   * - 0x68
     - ``IC_MISSES``
     - RO
     - demand reads accepted on AR
   * - 0x70
     - ``ITLB_MISSES``
     - RO
     - walks issued
   * - 0x78
     - ``TC_HITS``
     - RO
     - trace blocks whose micro-ops were written into the micro-op queue, full and partial
       (up to two in a cycle)
   * - 0x80
     - ``P1_OVERRIDES``
     - RO
     - P1 predictions that overrode the micro-BTB's (each costs one bubble)
   * - 0x88
     - ``IC_ACCESSES``
     - RO
     - I-cache read requests of the fetch pipeline that were accepted, a request repeated
       while a miss is retried included
   * - 0x90
     - ``PF_ISSUED``
     - RO
     - AR reads issued for prefetch
   * - 0x98
     - ``PF_USEFUL``
     - RO
     - prefetched lines later hit by a fetch lookup, each line counted once
   * - 0xA0
     - ``ITLB_LK_MISSES``
     - RO
     - cycles in which the fetch pipeline looked up the ITLB and got neither a translation
       nor a fault, so a lookup that waits for a walk counts in every cycle
   * - 0xA8
     - ``TC_PARTIAL``
     - RO
     - the partial hits among ``TC_HITS``
   * - 0xB0
     - ``TC_FILLS``
     - RO
     - trace lines written into the trace cache
   * - 0xB8
     - ``TC_DROPS``
     - RO
     - cycles in which the fill unit dropped its open line or a queued line, or a trace write
       in progress was cancelled (several drops in one cycle count once)
   * - 0xC0
     - ``TC_KILLS``
     - RO
     - cycles in which at least one valid trace line was killed
   * - 0xC8
     - ``UOPQ_EMPTY``
     - RO
     - cycles with ``m_uop_valid[0]`` low
   * - 0xD0
     - ``RENAME_STALLS``
     - RO
     - cycles with ``m_uop_valid[0]`` high and ``m_uop_ready`` low
   * - 0xD8
     - ``PAIRS``
     - RO
     - pairs issued by next-PC select (two blocks in one cycle), counted when the second
       block is written into the FTQ
   * - 0xE0
     - ``P1B_OVERRIDES``
     - RO
     - P1B checks of a pair's second block that overrode the micro-BTB's pair
   * - 0xE8
     - ``LK_CONFLICTS``
     - RO
     - cycles in which next-PC select held a lookup because a training or trace-fill write
       took an array that it reads
   * - 0xF0
     - ``TC_RD_CONFLICTS``
     - RO
     - cycles in which a trace block ready for delivery waited because a trace-fill write took
       the data-array copy that it reads

Writes to read-only registers are ignored. An offset that the table does not list, including one
that is not a multiple of 8, reads as zero, and a write to it is ignored. A write to a counter
leaves its count unchanged. Counters are 64 bits, count from reset and wrap, and count in every
cycle outside reset (``UOPQ_EMPTY`` included). Events in reset cycles are not counted.

Every event is registered for one cycle before it is added to its counter. A read adds the
registered events back in, so the lag is not visible at the port:

* A read returns the events of every cycle before the one in which it is accepted.
* An event in the cycle in which a read is accepted is not in that read. The next read
  includes it, even when it is accepted in the very next cycle.
* A read accepted in the first cycle after reset returns zero from every counter, ``CYCLES``
  included. A read accepted ``n`` cycles later returns ``n`` from ``CYCLES``.

``TC_DISABLE`` makes every trace lookup miss and stops trace fills, so every block is fetched
through the I-cache. A write that sets it takes effect in the next cycle, in which every trace
line is cleared, the trace write queue is emptied, a write in progress is cancelled, the open
fill line is dropped and the micro-ops in the fetch pipeline are marked unfit for filling, as
for fence.i. A trace block that was predicted before the clear and not yet read is fetched
again through the I-cache. Clearing the bit lets the trace cache fill again from empty. The bit
never changes the correct-path micro-op stream, only the path and timing of its delivery and
the trace counters.

``PAIR_DISABLE`` makes next-PC select issue one block per cycle and the fetch pipeline take one
trace block per cycle, as with a single-block front end. A write that sets it takes effect in
the next cycle. Pairs already predicted stay in the FTQ as two entries and are delivered one
per cycle. ``TC_DISABLE`` has the same effect on pairs while it is set, because only trace
blocks pair. Neither bit changes the correct-path micro-op stream.

History and return stack
------------------------

The global history is a taken-path history. Every taken control transfer (a taken conditional
branch, and every ``jal`` and ``jalr``) appends two bits, and nothing else changes it. For a
transfer whose instruction ends at address ``E`` (``pc + 2`` or ``pc + 4``) and whose target is
``T``, the two bits are::

    h = E[2:1] ^ E[4:3] ^ T[2:1] ^ T[4:3]

``h[0]`` is appended first, then ``h[1]``. After reset the history is empty and reads as zeros.
A trace block that holds several taken transfers appends their bits in program order, so the
history does not depend on how the path was cut into blocks.

The return stack follows the link-register rules of the transfer kinds. ``CALL`` and ``ICALL``
push ``E``. ``RET`` pops. ``CORET`` pops, then pushes ``E``. The rules apply to every transfer
one at a time in program order, also to calls inside one trace block. It behaves as a circular
stack of 32 slots with a depth from 0 to 63:

* A push writes slot ``depth mod 32`` and increments the depth, which stays at 63 once there.
* A pop decrements the depth, which stays at 0 once there.
* The top is slot ``(depth - 1) mod 32`` while the depth is above 0, and 0 at depth 0.

A call chain deeper than 32 therefore overwrites the slots of its oldest calls. Once the returns
have unwound the newest 32 levels, a return gets the address of the call 32 levels above its own,
and the back end's redirect corrects it. A push at depth 63 changes neither the depth nor the
top, but a return later in the same FTQ entry is predicted to the address of the last call
pushed before it in that entry. After reset the depth is 0.

Observation points
~~~~~~~~~~~~~~~~~~

The checker ``lfe_obs`` is bound into ``lfe_top`` as instance ``u_obs`` and gives the
testbench the following signals without opening unit bodies.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Width
     - Meaning
   * - ``u_obs.hist_newest``
     - 64
     - the newest 64 history bits, bit 0 the most recently appended
   * - ``u_obs.hist_check``
     - 1
     - high in the second cycle after a redirect that names an entry is sampled
   * - ``u_obs.ras_top``
     - 64
     - the speculative return-stack top, 0 while the depth is 0
   * - ``u_obs.ras_depth``
     - 6
     - the speculative return-stack depth, 0 to 63
   * - ``u_obs.trace_wr``
     - 1
     - trace micro-ops enter the micro-op queue at the end of this cycle
   * - ``u_obs.decode_wr``
     - 1
     - decoded micro-ops enter the micro-op queue at the end of this cycle, unless
       ``s_redirect_valid`` is high in it
   * - ``u_obs.trace_ftq_idx``
     - 6
     - the FTQ index of the trace micro-ops of ``trace_wr``
   * - ``u_obs.decode_ftq_idx``
     - 6
     - the FTQ index of the decoded micro-ops of ``decode_wr``
   * - ``u_obs.trace_wr2``
     - 1
     - a second trace block's micro-ops enter the micro-op queue at the end of this cycle,
       behind those of ``trace_wr`` (only with ``trace_wr``)
   * - ``u_obs.trace_ftq_idx2``
     - 6
     - the FTQ index of the trace micro-ops of ``trace_wr2``

The cycle accounting of the measurements also reads the following event signals. Each is high
in the cycle whose edge the event belongs to, as the counter it feeds would count it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Width
     - Meaning
   * - ``u_obs.trace_uops``
     - 5
     - micro-ops that the trace path writes into the micro-op queue at the end of this cycle,
       both blocks together
   * - ``u_obs.decode_uops``
     - 4
     - micro-ops that the decode path writes into the micro-op queue at the end of this cycle, 0
       when ``s_redirect_valid`` is high
   * - ``u_obs.block_taken``
     - 1
     - an FTQ entry is taken by the fetch pipeline (``BLOCKS``)
   * - ``u_obs.trace_hit``
     - 1
     - a trace block is written into the micro-op queue (``TC_HITS``)
   * - ``u_obs.trace_partial``
     - 1
     - that trace block is a partial hit (``TC_PARTIAL``)
   * - ``u_obs.trace_hit2``, ``u_obs.trace_partial2``
     - 1
     - the same for the second trace block of ``trace_wr2``
   * - ``u_obs.block_taken2``
     - 1
     - a second FTQ entry is taken by the fetch pipeline in the same cycle (``BLOCKS``)
   * - ``u_obs.pair``
     - 1
     - the second block of a pair is written into the FTQ (``PAIRS``)
   * - ``u_obs.p1b_override``
     - 1
     - P1B overrides the second block of a pair (``P1B_OVERRIDES``)
   * - ``u_obs.lk_conflict``
     - 1
     - P0 holds a lookup because a trace-fill tag write took an array that it reads
   * - ``u_obs.train_yield``
     - 1
     - P0 holds a lookup because a training write took an array that it reads
       (``LK_CONFLICTS`` counts the cycles with either)
   * - ``u_obs.rd_conflict``
     - 1
     - a trace block ready for delivery waits for a trace-fill write (``TC_RD_CONFLICTS``)
   * - ``u_obs.override``
     - 1
     - P1 overrides the micro-BTB (``P1_OVERRIDES``)
   * - ``u_obs.decode_redirect``
     - 1
     - predecode raises a decode redirect (``DREDIRECTS``)
   * - ``u_obs.name_restart``
     - 1
     - fetch raises a trace name-mismatch redirect (``trc_rdr_valid``)
   * - ``u_obs.tag_refused``
     - 1
     - the trace tag port is not ready and no lookup goes, so P0 waits
   * - ``u_obs.fetch_miss``
     - 1
     - the I-cache answers a fetch request with neither data nor an error, first try or retry
   * - ``u_obs.itlb_wait``
     - 1
     - a fetch lookup gets neither a translation nor a fault (``ITLB_LK_MISSES``)
   * - ``u_obs.ftq_unfetched``
     - 1
     - the FTQ holds an entry that the fetch pipeline has not taken (``fetch_valid``)
   * - ``u_obs.ftq_full``
     - 1
     - P1 holds a block and the FTQ is full
   * - ``u_obs.train``
     - 1
     - a committed entry is sent to the predictors for training (``trn_valid``)
   * - ``u_obs.train2``
     - 1
     - a second committed entry is sent in the same cycle (``trn2_valid``, only with
       ``train``)
   * - ``u_obs.btb_train_drop``
     - 1
     - the main BTB drops a training update (its ``trn_drop_event``)
   * - ``u_obs.tage_train_drop``
     - 1
     - TAGE drops a training update (its ``trn_drop_event``)
   * - ``u_obs.btb_train_drop2``, ``u_obs.tage_train_drop2``
     - 1
     - the same for the update of the second committed entry (``trn2_drop_event``)

``trace_wr`` and ``decode_wr`` are never high together. The first of them to rise after a
redirect tells which path delivers the first micro-op of the new path, and so which redirect
limit applies.

When ``hist_check`` is high, ``hist_newest`` equals the newest 64 bits of the history of the
correct path up to the redirect point. That history holds every taken transfer that retires
before the named instruction, and the named instruction itself when the redirect is Branch or
After with ``s_redirect_taken = 1``.

When ``hist_check`` is high, ``ras_top`` and ``ras_depth`` also equal the top and depth of the
correct path's return stack, under the rule of `History and return stack`_, after every
instruction that retires before the named one, and after the named one itself when the redirect
is Branch or After.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Requests in one cycle
     - Outcome
   * - redirect and commit of the entry it names
     - commit first, then the redirect truncates the entry (with two commits, only the second
       may be named)
   * - redirect and fence.i, sfence.vma, invalidation or register access
     - independent, each as if alone
   * - invalidation of a line whose fill is in flight
     - the fill is stale, the line ends invalid, a later miss refills it
   * - invalidation and install of the same line
     - cannot meet, because ``s_inval_ready`` is low in an install cycle; an invalidation
       accepted before the install leaves the line invalid
   * - invalidation or fence.i and the allocation of a fill buffer for the line
     - the new buffer starts stale, and a later miss allocates another
   * - fence.i with fills in flight
     - every one of them is stale
   * - fence.i and invalidation
     - both take effect, order free
   * - sfence.vma with a walk in flight
     - the walk is stale if the request could cover it, else it installs as usual
   * - a miss on a line whose only fill buffer is stale
     - a new buffer is allocated; both reads may be in flight at once on different IDs
   * - ``TC_DISABLE`` set in mid-traffic
     - The register changes at the end of the write cycle, and the trace cache is cleared in
       the next cycle as described under `Registers`_.
   * - redirect and a trace line that the fill unit completes in the same cycle
     - A back-end redirect drops the group being scanned, so the line does not complete, and
       no line is queued in that cycle or in the repair cycle. The open line is then kept only
       when the redirect names a later slot of the FTQ entry that holds its last micro-op, or a
       trace block delivered after that micro-op.
       A decode or trace name-mismatch redirect drops it when it names no entry or an entry
       that the line holds, unless it names a later slot of the line's last entry. Lines
       already queued are kept.
   * - invalidation or install and a trace line that records the killed I-cache location
     - Every valid trace line, open line and queued line that records the location is
       dropped, a queued line is not offered in that cycle, and a write in progress of such a
       line is cancelled. A trace data write of another line in that cycle sets no valid bit
       and is repeated.
   * - fence.i or sfence.vma and trace lines queued, open or being written
     - All of them are dropped and every trace line is cleared, as for setting
       ``TC_DISABLE``.

Model checking
--------------

The fill, invalidation, fence.i and kill rules above were checked with two Murphi models,
described with their sizes, results, counterexamples and the rules they settled in *Model
checking of the fill and kill protocol* (``doc/model_results.rst``). The rules visible at the
ports are the ones stated in this note: an error fill is answered only after its last beat;
an invalidation is not accepted while an install is ready, and an install is not started in
the cycle after an invalidation is accepted; fence.i is not accepted in an install cycle; and a
lookup that starts in the cycle after an invalidation or fence.i is accepted misses the old
bytes.

Measurement conditions
----------------------

Bandwidth is committed correct-path micro-ops divided by the cycles from the first redirect to
the last commit. It is measured with rename always ready, branch resolution 10 cycles after
delivery, commit 20 cycles after delivery, L2 fill latency 20 cycles and walk latency 20
cycles, the same for runs with and without ``TC_DISABLE``. Because rename is always ready,
``RENAME_STALLS`` must read 0 at the end of a measured program. Every cycle of the measured
window is also assigned to one cause at the rename interface, by the rule in "Cycle
accounting" of the test plan (``doc/test_plan.rst``).
