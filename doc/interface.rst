Flagler-LSU interface specification
===================================

Flagler-LSU executes the loads, stores, atomics and fences of one RV64GC hart
under the RISC-V weak memory model (RVWMO). It sits between the core's dispatch,
issue and commit logic and the cluster's coherent L2. The block has one clock
(``clk``) and one synchronous, active-high reset (``rst``). Every port is
sampled on the rising edge of ``clk``.

This document is the binding description of what you see at the block's ports.
The coherence channels are described in more depth in the Flagler-LSU coherence
protocol.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``LQ_ENTRIES``
     - 72
     - 32 to 96
     - Load queue entries
   * - ``SQ_ENTRIES``
     - 48
     - 24 to 64
     - Store queue entries
   * - ``MSHR_COUNT``
     - 16
     - 4 to 16
     - Miss status holding registers, shared by loads and the store buffer
   * - ``L1_WAYS``
     - 8
     - 4 to 8
     - L1 data cache ways at 128 sets of 64 bytes (64 KiB at 8 ways, 32 KiB at 4)
   * - ``SB_ENTRIES``
     - 16
     - 16
     - Committed store buffer entries

The physical memory attribute (PMA) map is set by three more parameters,
``PMA_BASE``, ``PMA_LIMIT`` and ``PMA_CLASS``, each an array of four regions.
They are described under `Physical memory attributes`_. The writeback buffer
has 8 entries and the DTLB 48. These are fixed. Widths below use
``LQI = $clog2(LQ_ENTRIES)`` and ``SQI = $clog2(SQ_ENTRIES)``. Other widths come
from the package ``flg_pkg``.

Queue positions
---------------

The load queue (LQ) and the store queue (SQ) are circular. A queue *position*
is ``{wrap, index}``: the index counts from 0 to N-1, and the wrap bit toggles
every time the index wraps from N-1 to 0. Position a is older than position b
when the wrap bits are equal and a's index is smaller, or when the wrap bits
differ and a's index is larger or equal. Equal indices with different wrap bits
occur only for the head of a full queue compared with its tail, and the head
is older. Tails, flush tails and the SQ tail that a load records are
positions. Issue and writeback ports carry only the index.

Every LQ entry records the SQ tail at its dispatch, and every SQ entry the LQ
tail. A store is older than a load when the store's position is older than the
SQ tail that the load recorded.

Operation kinds
---------------

.. list-table::
   :header-rows: 1

   * - ``dispatch_kind``
     - Code
     - Takes
     - Issued through
     - Result
   * - ``KIND_LOAD``
     - 0
     - LQ
     - a load pipe
     - load writeback
   * - ``KIND_STORE``
     - 1
     - SQ
     - store-address and store-data ports
     - store completion
   * - ``KIND_LR``
     - 2
     - LQ
     - load pipe 0
     - load writeback on pipe 0
   * - ``KIND_SC``
     - 3
     - LQ and SQ
     - store-address and store-data ports
     - load writeback on pipe 0 (0 on success, 1 on failure)
   * - ``KIND_AMO``
     - 4
     - LQ and SQ
     - store-address and store-data ports
     - load writeback on pipe 0
   * - ``KIND_FENCE``
     - 5
     - SQ
     - not issued
     - store completion
   * - ``KIND_FENCE_I``
     - 6
     - SQ
     - not issued
     - store completion and a flush request
   * - ``KIND_SFENCE``
     - 7
     - SQ
     - rs1 on the store-address port, rs2 on the store-data port
     - store completion and a flush request

Sizes are ``SIZE_BYTE`` (0), ``SIZE_HALF`` (1), ``SIZE_WORD`` (2) and
``SIZE_DOUBLE`` (3). The AMO operations are SWAP (0), ADD (1), XOR (2), AND (3),
OR (4), MIN (5), MAX (6), MINU (7) and MAXU (8). Fence predecessor and
successor sets use bit 0 for W, bit 1 for R, bit 2 for O and bit 3 for I. For
``KIND_SFENCE`` the predecessor field is reused: bit 0 is set when rs1 is not
x0 (an address is given) and bit 1 when rs2 is not x0 (an ASID is given).

An LR is issued on load pipe 0 like a load. An SC or AMO is issued like a store,
its address on the store-address port and its data (the rs2 value) on the
store-data port. Its address pass reports completion on the store completion
port, with any fault. Its result, or the same fault, comes later on load
writeback port 0 with its LQ index. The one exception is an error response to
the atomic's own GetM, which arrives only when the atomic runs: the completion
then reports no fault and the writeback reports the access fault. The core commits an SC or AMO after both.
The section `Atomics`_ gives the rules.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 360 MHz target
   * - ``rst``
     - in
     - 1
     - Synchronous reset, active high

Dispatch
~~~~~~~~

Up to three memory operations a cycle, in program order, slot 0 oldest.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``dispatch_ready``
     - out
     - 1
     - A register, forced low by ``rst`` in the same cycle. The core dispatches only while it is high
   * - ``dispatch_valid``
     - in
     - 3
     - One bit per slot. Valid bits are contiguous from slot 0
   * - ``dispatch_kind``
     - in
     - 3 x 3
     - Operation kind
   * - ``dispatch_rob_id``
     - in
     - 3 x 8
     - ROB id
   * - ``dispatch_dest``
     - in
     - 3 x 8
     - Destination register tag, returned on writeback and wakeup
   * - ``dispatch_size``
     - in
     - 3 x 2
     - Access size
   * - ``dispatch_unsigned``
     - in
     - 3
     - Zero-extend the loaded value (LBU, LHU, LWU)
   * - ``dispatch_amo_op``
     - in
     - 3 x 4
     - AMO operation
   * - ``dispatch_aq``, ``dispatch_rl``
     - in
     - 3, 3
     - Acquire and release bits of atomics
   * - ``dispatch_fence_pred``, ``dispatch_fence_succ``
     - in
     - 3 x 4, 3 x 4
     - Fence sets, or the SFENCE.VMA operand flags
   * - ``dispatch_fence_tso``
     - in
     - 3
     - FENCE.TSO
   * - ``dispatch_pc``
     - in
     - 3 x 64
     - Address of the instruction, used only by the dependence predictor
   * - ``lq_tail``
     - out
     - LQI+1
     - Registered LQ tail position
   * - ``lq_free_count``
     - out
     - $clog2(LQ_ENTRIES+1)
     - Registered number of free LQ entries
   * - ``sq_tail``
     - out
     - SQI+1
     - Registered SQ tail position
   * - ``sq_free_count``
     - out
     - $clog2(SQ_ENTRIES+1)
     - Registered number of free SQ entries

The core computes each operation's queue position itself. The first LQ-taking
operation of a cycle gets ``lq_tail``, the next one ``lq_tail`` plus one, and so
on, and likewise for the SQ. The core must not dispatch more LQ-taking
operations in a cycle than ``lq_free_count`` shows in that cycle, nor more
SQ-taking operations than ``sq_free_count``. The core must not dispatch in a
cycle in which it asserts ``flush_valid``.

Load issue
~~~~~~~~~~

One port per load pipe (index p = 0, 1).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``ld_issue_valid[p]``
     - in
     - 1
     - Issue a load
   * - ``ld_issue_ready[p]``
     - out
     - 1
     - A register, forced low by ``rst`` in the same cycle. A load is accepted in a cycle with valid and ready high
   * - ``ld_issue_lq_index[p]``
     - in
     - LQI
     - LQ index of the load
   * - ``ld_issue_base[p]``
     - in
     - 64
     - Base register value
   * - ``ld_issue_offset[p]``
     - in
     - 12
     - Immediate offset, sign-extended by the block

A load may be issued on either pipe from the cycle after its dispatch, in any
order relative to other loads, and exactly once. The block replays it internally as
often as needed. The oldest ready load is picked for a pipe within three
cycles, and a load replayed more than 8 times (``REPLAY_STARVE_LIMIT``) is
starved and takes pipe 0 when it is the oldest ready load, unless pipe 0 is
held for a split load. ``ld_issue_ready[p]`` is low in a cycle in which the block
uses the pipe for a replay. The replay selector decides this one cycle ahead,
so the ready output is a register.

Store-address and store-data issue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``sta_issue_valid``
     - in
     - 1
     - Issue a store address (or SFENCE.VMA rs1)
   * - ``sta_issue_ready``
     - out
     - 1
     - A register, forced low by ``rst`` in the same cycle
   * - ``sta_issue_sq_index``
     - in
     - SQI
     - SQ index
   * - ``sta_issue_base``
     - in
     - 64
     - Base register value
   * - ``sta_issue_offset``
     - in
     - 12
     - Immediate offset
   * - ``std_issue_valid``
     - in
     - 1
     - Issue store data (or SFENCE.VMA rs2)
   * - ``std_issue_ready``
     - out
     - 1
     - A register, forced low by ``rst`` in the same cycle
   * - ``std_issue_sq_index``
     - in
     - SQI
     - SQ index
   * - ``std_issue_data``
     - in
     - 64
     - Store data, in the low bytes for narrow stores

The address and the data of a store may be issued in either order, each exactly
once. For SFENCE.VMA the core must issue rs1 when ``dispatch_fence_pred[0]`` was
set and rs2 when ``dispatch_fence_pred[1]`` was set. An x0 operand may be issued
or not, but never after the SFENCE.VMA has completed.

Load writeback
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``wb_valid[p]``
     - out
     - 1
     - A load completes
   * - ``wb_lq_index[p]``
     - out
     - LQI
     - Its LQ index
   * - ``wb_rob_id[p]``
     - out
     - 8
     - Its ROB id
   * - ``wb_dest[p]``
     - out
     - 8
     - Its destination tag
   * - ``wb_data[p]``
     - out
     - 64
     - Loaded value, sign- or zero-extended
   * - ``wb_exception[p]``
     - out
     - 1
     - The load faulted. ``wb_data`` is then undefined
   * - ``wb_cause[p]``
     - out
     - 5
     - Exception cause
   * - ``wb_tval[p]``
     - out
     - 64
     - Faulting virtual address

The core always accepts a writeback. Every load that is not flushed writes back
exactly once.

Store completion
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``st_done_valid``
     - out
     - 1
     - An SQ entry completed
   * - ``st_done_sq_index``
     - out
     - SQI
     - Its SQ index
   * - ``st_done_rob_id``
     - out
     - 8
     - Its ROB id
   * - ``st_done_exception``
     - out
     - 1
     - The store faulted
   * - ``st_done_cause``
     - out
     - 5
     - Exception cause
   * - ``st_done_tval``
     - out
     - 64
     - Faulting virtual address

A store reports completion in the fourth cycle after its address issue, with any
fault, or later when its address misses in the DTLB (the store-address pipe then
holds the store, keeps ``sta_issue_ready`` low and retries the lookup). A fence, FENCE.I or SFENCE.VMA reports completion when it has finished.
The core commits a store only after its completion and its data issue, and
commits the other SQ kinds after their completion.

Speculative wakeup and cancel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``wakeup_valid[p]``
     - out
     - 1
     - A load on pipe p is expected to write back two cycles later
   * - ``wakeup_dest[p]``
     - out
     - 8
     - Its destination tag
   * - ``cancel_valid[p]``
     - out
     - 1
     - The wakeup of the previous cycle on pipe p is revoked
   * - ``cancel_dest[p]``
     - out
     - 8
     - Destination tag of the revoked wakeup

Commit, flush and status
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``commit_lq_count``
     - in
     - 2
     - Number of LQ heads committed this cycle (0 to 3)
   * - ``commit_sq_count``
     - in
     - 2
     - Number of SQ heads committed this cycle (0 to 3)
   * - ``oldest_rob_id``
     - in
     - 8
     - ROB id of the oldest uncommitted instruction before this cycle's commits, so an instruction that ``commit_lq_count`` or ``commit_sq_count`` commits in this cycle is still named. Named after the commits, an atomic could start in the cycle in which an older store commits, before the store reaches the store buffer
   * - ``flush_valid``
     - in
     - 1
     - Flush younger operations
   * - ``flush_rob_id``
     - in
     - 8
     - First flushed ROB id
   * - ``flush_lq_tail``
     - in
     - LQI+1
     - LQ tail position to restore
   * - ``flush_sq_tail``
     - in
     - SQI+1
     - SQ tail position to restore
   * - ``flush_req_valid``
     - out
     - 1
     - The block asks the core for a flush (one-cycle pulse)
   * - ``flush_req_rob_id``
     - out
     - 8
     - ROB id of the operation named by the request
   * - ``flush_req_younger_only``
     - out
     - 1
     - Low: flush the named load and everything younger. High: flush only what is younger than the named operation
   * - ``nonspec_busy``
     - out
     - 1
     - A non-speculative operation has sent a request outside the block. The core must not flush it

An SC or AMO is committed with both counts, because it holds an entry in each
queue.

Translation state
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``priv``
     - in
     - 2
     - Current privilege (0 U, 1 S, 3 M)
   * - ``satp_mode``
     - in
     - 4
     - 0 Bare, 8 Sv39, 9 Sv48
   * - ``satp_asid``
     - in
     - 16
     - Current ASID
   * - ``status_sum``, ``status_mxr``, ``status_mprv``
     - in
     - 1 each
     - mstatus.SUM, MXR and MPRV
   * - ``status_mpp``
     - in
     - 2
     - mstatus.MPP

The effective privilege of a data access is ``status_mpp`` when ``priv`` is M
and ``status_mprv`` is set, and ``priv`` otherwise. Translation is on when the
effective privilege is below M and ``satp_mode`` is Sv39 or Sv48. The core
flushes every operation younger than an instruction that changes any of these
inputs or a PMP register.

CSR port
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``csr_valid``
     - in
     - 1
     - CSR access
   * - ``csr_write``
     - in
     - 1
     - Write (otherwise read)
   * - ``csr_addr``
     - in
     - 12
     - CSR address
   * - ``csr_wdata``
     - in
     - 64
     - Write data
   * - ``csr_resp_valid``
     - out
     - 1
     - Answer, one cycle after the access
   * - ``csr_resp_rdata``
     - out
     - 64
     - Read data (the value before a write)
   * - ``csr_resp_error``
     - out
     - 1
     - The address is not implemented by the block

An access may come in any cycle, also in the cycle of the previous answer. The
registers are listed under `Registers`_.

L2 TLB port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``ptw_req_valid``
     - out
     - 1
     - Translation request
   * - ``ptw_req_ready``
     - in
     - 1
     - The L2 TLB takes the request
   * - ``ptw_req_id``
     - out
     - 2
     - Request id (one per DTLB miss slot)
   * - ``ptw_req_vpn``
     - out
     - 52
     - VA[63:12]
   * - ``ptw_req_asid``
     - out
     - 16
     - ASID
   * - ``ptw_resp_valid``
     - in
     - 1
     - Answer. The block always accepts it
   * - ``ptw_resp_id``
     - in
     - 2
     - Id of the request answered
   * - ``ptw_resp_ppn``
     - in
     - 44
     - Leaf PPN (for a superpage, the low PPN bits of the page are ignored)
   * - ``ptw_resp_level``
     - in
     - 2
     - Page size: 0 4 KiB, 1 2 MiB, 2 1 GiB
   * - ``ptw_resp_flags``
     - in
     - 8
     - Leaf PTE bits V, R, W, X, U, G, A, D (bits 0 to 7)
   * - ``ptw_resp_page_fault``
     - in
     - 1
     - The walk found no valid leaf (invalid or reserved PTE, misaligned superpage)
   * - ``ptw_resp_access_fault``
     - in
     - 1
     - The walk itself hit an access fault
   * - ``sfence_req_valid``
     - out
     - 1
     - SFENCE.VMA for the L2 TLB
   * - ``sfence_req_ready``
     - in
     - 1
     - The L2 TLB takes it
   * - ``sfence_req_has_vaddr``
     - out
     - 1
     - An address is given
   * - ``sfence_req_vpn``
     - out
     - 52
     - Its VPN
   * - ``sfence_req_has_asid``
     - out
     - 1
     - An ASID is given
   * - ``sfence_req_asid``
     - out
     - 16
     - The ASID
   * - ``sfence_done``
     - in
     - 1
     - The L2 TLB has applied the fence (one-cycle pulse)

Up to four requests are outstanding, one per id. The L2 TLB may answer them in
any order. The L2 TLB returns an Sv48 512 GiB page as the 1 GiB page that
contains the address. Permission checks (R, W, X, U, SUM, MXR, A, D) are made in
the block, so the L2 TLB reports a valid leaf even when the access would not be
allowed.

Coherence channels
~~~~~~~~~~~~~~~~~~

Four valid/ready channels connect the block to the coherent L2. Each transfer
happens in a cycle with valid and ready high. A sender keeps its payload stable
while valid is high and ready low.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``creq_valid``, ``creq_ready``
     - out, in
     - 1, 1
     - Request channel, L1 to L2
   * - ``creq_opcode``
     - out
     - 3
     - ``REQ_GET_S``, ``REQ_GET_M``, ``REQ_PUT_M``, ``REQ_UNCACHED_READ``, ``REQ_UNCACHED_WRITE``
   * - ``creq_id``
     - out
     - 5
     - Transaction id: MSHR 0 to 15, writeback entry 16 to 23, uncached 24
   * - ``creq_addr``
     - out
     - 56
     - Physical address (line-aligned for Get and Put)
   * - ``creq_beat``
     - out
     - 1
     - Data beat of a PutM (beat 0 first)
   * - ``creq_data``
     - out
     - 256
     - Data of a PutM beat or an uncached write
   * - ``creq_mask``
     - out
     - 32
     - Byte mask of an uncached write
   * - ``cresp_valid``, ``cresp_ready``
     - in, out
     - 1, 1
     - Response channel, L2 to L1
   * - ``cresp_opcode``
     - in
     - 3
     - ``RESP_DATA_S``, ``RESP_DATA_E``, ``RESP_DATA_M``, ``RESP_UPGRADE``, ``RESP_PUT_ACK``, ``RESP_UNCACHED_DATA``, ``RESP_UNCACHED_ACK``
   * - ``cresp_id``
     - in
     - 5
     - Id of the request answered
   * - ``cresp_beat``
     - in
     - 1
     - Data beat (beat 0 first)
   * - ``cresp_data``
     - in
     - 256
     - Data beat
   * - ``cresp_error``
     - in
     - 1
     - The request failed
   * - ``snp_valid``, ``snp_ready``
     - in, out
     - 1, 1
     - Snoop channel, L2 to L1
   * - ``snp_opcode``
     - in
     - 1
     - ``SNOOP_INVALIDATE``, ``SNOOP_DOWNGRADE``
   * - ``snp_addr``
     - in
     - 56
     - Line address
   * - ``srsp_valid``, ``srsp_ready``
     - out, in
     - 1, 1
     - Snoop response channel, L1 to L2
   * - ``srsp_opcode``
     - out
     - 2
     - ``SRESP_ACK``, ``SRESP_ACK_DATA``, ``SRESP_GRANT_ACK``
   * - ``srsp_id``
     - out
     - 5
     - MSHR id of a grant acknowledgement
   * - ``srsp_addr``
     - out
     - 56
     - Line address of a snoop response
   * - ``srsp_beat``
     - out
     - 1
     - Data beat
   * - ``srsp_data``
     - out
     - 256
     - Data beat

Beat 0 carries bytes 0 to 31 of the line and beat 1 bytes 32 to 63. The
opcodes and their codes are given in the Flagler-LSU coherence protocol,
Channels.

Events
~~~~~~

Every event output is a count for one cycle, and the core's performance
counters add them up. The event outputs are driven from flops. Each one except
``evt_store_error``, ``evt_atomic``, ``evt_sc_fail`` and ``evt_uncached``, whose
timing their rows give, is seen in the cycle after its cause (the pipe stage,
array read or handshake that it counts). For example, a load that enters pipe 0
in cycle t is counted on ``evt_load_issue[0]`` in cycle t+1, and a snoop
accepted in cycle t on ``evt_snoop`` in cycle t+1. An event of the last cycle
before a reset is therefore seen in the first cycle of the reset, and every
event output is zero from the second reset cycle on.

``evt_store_error`` is registered twice. The store buffer and the uncached path
each count their errors of a cycle in a register, and the block adds the two
counts in one more register, so an error is seen at least two cycles after the
response that carries it. The port is a count from 0 to 3, wide enough for every
source in one cycle: a grant error and a PutM error in the store buffer and an
uncached write error. No error waits for a later cycle and none is dropped.
A grant error counts once when it drops committed stores from the store buffer,
however many entries it drops. An error answer that drops no store, such as the
answer to the GetM of an LR, SC or AMO, is not counted.
The delay from a response to its unit's count is not specified, so a test must
add up ``evt_store_error`` after the traffic has ended, not compare it cycle by
cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Counts
   * - ``evt_load_issue[p]``
     - 1
     - A load pass entered pipe p (issue or replay)
   * - ``evt_load_complete[p]``
     - 1
     - A load wrote back without an exception
   * - ``evt_load_replay[p]``
     - 1
     - A load pass ended in a replay
   * - ``evt_bank_conflict[p]``
     - 1
     - A load lost its data bank or tag port
   * - ``evt_way_mispredict[p]``
     - 1
     - A load hit in a way other than the predicted one, or hit without a
       predicted way
   * - ``evt_dtlb_miss[p]``
     - 1
     - A load missed in the DTLB
   * - ``evt_l1_miss[p]``
     - 1
     - A load missed in the L1
   * - ``evt_data_way_reads``
     - 3
     - Data-way reads by loads, re-reads and store merge reads
   * - ``evt_mshr_busy``
     - 5
     - MSHRs in use
   * - ``evt_snoop``
     - 1
     - A snoop was accepted
   * - ``evt_lq_full_search``
     - 1
     - The LQ made a full search for a snoop (a snoop that its filter let skip the search is not counted)
   * - ``evt_store_error``
     - 2
     - Committed stores, uncached stores and writebacks that met an error response
   * - ``evt_sb_full_search``
     - 1
     - The store buffer made a full search for a snoop (a snoop that its filter let skip the search is not counted)
   * - ``evt_lq_mark``
     - 1
     - An invalidation or eviction marked at least one completed load
   * - ``evt_atomic``
     - 1
     - An LR, SC or AMO completed (wrote back without an exception), seen in its writeback cycle
   * - ``evt_sc_fail``
     - 1
     - An SC failed, seen in its writeback cycle
   * - ``evt_snoop_wait``
     - 1
     - An accepted snoop is held, this cycle, by a lock-out window or an atomic in progress
   * - ``evt_uncached``
     - 1
     - An uncached read or write was sent, seen in the first cycle in which it is offered on the request channel, which is before the L2 takes it when the channel is stalled
   * - ``evt_split``
     - 2
     - Accesses split into two parts (load pipes and store-address pipe)
   * - ``evt_mdp_wait``
     - 2
     - Loads dispatched two cycles earlier that the dependence predictor ties to an older store

The LQ searches its completed loads for a snoop only when the snoop takes the
line from the L1 (an invalidation of a present line, or a downgrade of a line
held in E or M). A load that read a line which is no longer present was marked
when the line was evicted, so a snoop to an absent line has nothing to mark. The
LQ and the store buffer each keep a filter of the line addresses of their
entries, and skip the full search when no entry can hold the line. A filter
never skips a search that would find an entry. The LQ filter also screens the
store-address ordering check against completed loads. A completed split load
enters the LQ filter with both of its lines.

Both filters are partial line tag filters with no state of their own beyond
the held lookup lines described below. A lookup searches when a valid slot has
the same 12-bit tag as the lookup's line. Bit b of the tag of a line is the XOR
of the line-address bits i (PA bit i+6), i from 0 to 23, for which i mod 12
equals b. Lines that differ only in line-address bits 0 to 11 (one aligned
256 KiB block) never share a tag, and line-address bits 24 and up are not read.

The LQ filter has two slots per entry, the line of its load and, for a split
load only, the line of its second part. A slot is valid while its load is
completed or waits for a miss to be handed over to it, because such a load can
complete without another pass. The store buffer's filter has one slot per
entry, valid while the entry holds a cached store. A slot enters and leaves
the filter in the cycle its entry enters and leaves those states, so no search
follows an entry that has gone, and a search in the cycle an entry is written
or freed sees the entry as the full search does.

Each lookup has its own bank of line comparators (the LQ's loss lookup, the
LQ's store-address lookup and the store buffer's loss lookup), and the filter
holds that bank's lookup operand. In a cycle in which the filter passes a
lookup, the operand is the lookup's line. In every other cycle, including a
cycle with no lookup, the operand keeps the line of the last lookup that the
filter passed, so a skipped lookup does not toggle the comparators. A
resolving store's word offset, byte mask and SQ position are held in the same
way ahead of the LQ's per-entry word, overlap and age compares. The filter
and the full search decide in the lookup's own cycle, so the hold moves no
mark, violation or flush request.

Load timing
-----------

A load issued in cycle t (the AG stage) passes through the TLB stage in t+1, the
DATA stage in t+2 and the WB stage in t+3, and writes back in t+4. Every pass of
a replayed load takes the same stages. The data bank of an access is VA bits
5:3, the doubleword within its line.

.. list-table::
   :header-rows: 1

   * - Case
     - Wakeup
     - Cancel
     - Writeback
   * - Hit in the predicted way
     - t+2
     - none
     - t+4
   * - Every byte forwarded from older stores
     - t+2
     - none
     - t+4
   * - Hit in another way (way mispredict)
     - t+2, and again t+3
     - t+3
     - t+5
   * - L1 miss, forwarding wait, MSHRs full, or an older store address resolving over the load in its DATA or WB stage
     - t+2
     - t+3
     - after a later pass
   * - Bank or tag-port conflict in the AG stage, retried in t+1
     - t+3
     - none
     - t+5
   * - Bank or tag-port conflict found later or met again, DTLB miss
     - none
     - none
     - after a later pass
   * - Fault found by the DTLB or the address check
     - none
     - none
     - t+4 with the exception
   * - Fault found by the PMA check (no region or ``PMA_NONE``)
     - t+2
     - t+3
     - t+4 with the exception
   * - Load from non-cacheable memory or I/O
     - t+2
     - t+3
     - after its uncached read, without a wakeup
   * - Split load, both parts hit in their predicted ways or are forwarded
     - t+3
     - none
     - t+5
   * - Split load, any other outcome of either part
     - t+3, or none when the second part does not translate in t+2
     - t+4 after a wakeup
     - after a later pass
   * - Split load replayed after a way mispredict of either part, both parts hit or are forwarded
     - none
     - none
     - t+6, or t+7 when the second part hits in another way
   * - Split load, fault of either part
     - as above
     - t+4 after a wakeup
     - t+5 with the exception, or t+4 when the first part fails the address check

A cancel in cycle c revokes the wakeup of cycle c-1 on the same pipe and nothing
else. A mispredicted load whose forwarding check ends in a wait (its older store
has no data yet) is re-woken in t+3 and cancelled again in t+4. A cancel can
still appear for a load discarded by a flush in the same cycle, and the core
ignores it. A wakeup in the same cycle as a cancel is a new wakeup. On a way
mispredict the pipe cancels the load in its own TLB stage (the load issued in
t+1) in every case, so the mispredicted load and that load never compete for the
writeback slot. The cancelled load replays. A writeback can come without a
wakeup, for example for a fault.

Which way is predicted is not specified at the block's ports, so you must
accept either hit row of the table for every hit. The L1's own rules are given
under `Way predictor`_. A write to ``lsuctrl.WAYPRED_EN`` takes effect for
every load whose TLB stage comes after the cycle in which the write is
accepted on the CSR port.

A load takes a store's bytes in its DATA stage when the store's address pass has
reached its third cycle and its data has been issued by the load's TLB stage
(t+1), so data issued in t+1 still gives the wakeup in t+2 and the writeback in
t+4. When the youngest older store of a byte has its data issued later, the load
waits, and its wakeup of t+2 is cancelled in t+3.

Replays are invisible to the core except through ``ld_issue_ready``. A load that
replays is woken again by its later pass. A load that loses its data bank or tag
port in the AG stage is retried by its own pipe in t+1, unless the LQ has
claimed that cycle for a replay. ``ld_issue_ready`` of the pipe is low in t+1,
and the retry counts as a replay and a bank conflict in the events. A retried
pass that loses again replays through the LQ.

Store timing
------------

A store address issued in cycle t is added in t, translated in t+1, written to
the SQ and checked against younger loads in t+2, and completes in t+3 (the
fourth cycle), with ``st_done_valid``. If the check finds a younger load that
overlaps a byte of the store and did not take that byte from this store or a
younger one, the block raises ``flush_req_valid`` for the oldest such load in
the same cycle as the store's completion or earlier. The check covers completed
loads and loads still in a load pipe.

Miss and drain bounds
---------------------

Every MSHR frees within a bound, and the store buffer drains within a bound,
once the L2 and the L1 arrays answer in bounded time. The figures below are
for 2 MSHRs and 4 L1 ways, and they hold when:

- the L2 takes a request within 2 cycles of ``creq_valid`` and a snoop
  response within 2 cycles of ``srsp_valid``,
- the L2 sends each beat of a Get's answer within 6 cycles of taking the Get,
  and a Put acknowledgement within 8 cycles of the PutM's second beat,
- the L1 arrays take a tag probe, victim choice, state write, line read, lane
  write or merge read within 2 cycles and answer a probe, a read and a merge
  read in the next cycle, and
- no snoop and no uncached access arrives.

A fill beat is not in that list, because the bank arbiter itself bounds it
(see the Flagler-LSU coherence protocol, Fill writes). A merge read also waits
while the fill port is urgent, except the merge read of a line that an atomic
holds. That wait is not bounded while the port loses no beat (Known issues,
Found by design review).

An MSHR's busy time is the sum of the waits in the table, taken along its
longest path: two tag probes and two victim choices (the line can change under
it once), a writeback entry holding its line, its own victim read, the Get,
both fill beats, the install, the completion and the unlock.

.. list-table:: Waits of one MSHR at 2 MSHRs
   :header-rows: 1

   * - Wait
     - Cycles
   * - Tag probe grant, each
     - 3
   * - Tag probe answer, each, from the grant
     - 2
   * - Victim choice, each
     - 6
   * - Free writeback entry, each victim choice
     - 142
   * - Writeback entry holding the line (PutM pending)
     - 142
   * - Victim read into its writeback entry
     - 38
   * - Get grant
     - 15
   * - Get answer, each beat, from the grant
     - 8
   * - Fill beat write, each
     - 14
   * - Install and unlock state writes, each
     - 4
   * - Announcement and wake, each
     - 1
   * - Grant acknowledgement grant
     - 15
   * - Grant acknowledgement transfer
     - 1
   * - Own cycles, each step other than the completion (at most 11)
     - 3
   * - Own cycles of the completion, which include the acknowledgement hold
     - 63

The sum is 667 cycles, so every MSHR frees within 667 cycles of its
allocation. A writeback entry stays at most 142 cycles: 38 for its victim read,
96 for its PutM behind the other 7 entries, and 8 for the acknowledgement. At
other MSHR counts the arbitration waits grow with the count and no figure is
given, but the own cycles of each step are the same.

The store buffer drains because a GetM sent for an entry that may drain now is
acknowledged only after that entry has written its line, or 64 cycles after
the fill (see the Flagler-LSU coherence protocol, The grant acknowledgement),
and the L2 sends no snoop for the line in between. The store buffer chooses
each GetM a cycle before it offers it to the miss handling, and reports an
entry's line used in the cycle after the entry leaves. A GetM therefore counts
as sent for an entry that may drain when the entry could drain in the cycle
before the GetM was taken. Lane writes made before a loss stay made, and an
entry asks for the line again only once it may drain, so at most one of its
GetMs is sent without that mark. The
oldest entry, which no fence or older store holds back, therefore loses its
line once after a GetM sent without the mark, once for each data
bank that it has still to write, and once after each tag probe that found the
line in E or M. Such a probe needs a fill of the line between the loss and the
probe, and the store buffer asks for none, so without loads of the same hart to
the line the oldest entry loses its line at most 10 times. Two harts that
store to one line in a tight loop both drain: each grant of the line to a hart
lets that hart's oldest entry for the line write at least one bank, and its
whole line when its lane writes finish inside the window. The oldest entry
leaves after at most one more round than it has losses, each round a tag probe,
a GetM with its grant (within the MSHR bound) and its bank writes, and every
other entry leaves within that time for each entry ahead of it.

Contract with the core
----------------------

- Dispatch follows the rules under `Dispatch`_.
- Each dispatched load is issued exactly once, each store address and each
  store data exactly once. Fences and FENCE.I are not issued.
- The core commits operations in program order. It commits a load only after
  its writeback, and a store only after its completion and its data issue.
- LR, SC, AMO, fences, FENCE.I, SFENCE.VMA and I/O accesses execute only when
  their ROB id equals ``oldest_rob_id``. From the moment one of them has sent a
  request outside the block until it completes, ``nonspec_busy`` is high and the
  core must not flush it. Once one of them has completed, the core must commit
  it and must not flush it.
- A flush (``flush_valid``) discards every LQ entry whose position is not older
  than ``flush_lq_tail`` and every SQ entry not older than ``flush_sq_tail``.
  The tails become those positions. Both tails must be the queue tails at one
  point in program order, so that every discarded store is younger than every
  load that the flush keeps. Committed stores are never discarded. From
  the flush cycle on, the block presents no writeback, wakeup, completion or
  flush request for a discarded operation.
- A flush request is a one-cycle pulse. The core answers with a flush after at
  least one cycle. It must not commit the named load before that flush. A
  request with ``flush_req_younger_only`` low names a load that must re-execute
  (an ordering violation). One with the bit high names an SFENCE.VMA or FENCE.I
  whose younger operations may have used a stale translation or stale code.
- The core flushes younger operations after a CSR write that changes
  translation or protection, and after any change of the translation inputs.

Reset
-----

``rst`` resets the whole block, which has a single clock domain. Reset discards
everything the block holds: queued and committed stores, dirty lines and
outstanding transactions. While ``rst`` is high, every ready output
(``dispatch_ready``, ``ld_issue_ready``, ``sta_issue_ready``,
``std_issue_ready``, ``cresp_ready``, ``snp_ready``) is low and every valid
output is low. In the first cycle after ``rst`` falls, every port accepts
traffic.

The L2 and the L2 TLB must drop every transaction of this block in the same
reset, and the L2 must forget that this block holds any line. A response or a
snoop that the L2 sends after the reset for a transaction from before it would
land on a reallocated MSHR.

Faults
------

Faults are precise. A faulting access sends no request outside the block. When
several faults apply, the address-misaligned exception is reported first, then
the non-canonical page fault or the bare-mode access fault, then the faults
found by translation.

.. list-table::
   :header-rows: 1

   * - Cause
     - Load
     - Store
     - When
   * - Address misaligned
     - 4
     - 6
     - An LR, SC or AMO whose address is not a multiple of its size
   * - Access fault
     - 5
     - 7
     - Translation off and VA bits 63:56 not zero; the L2 TLB reports an access fault; the PA is in no PMA region; the PMP denies the access; an atomic to a region that is not cacheable memory; a split access with a part that is not cacheable memory; an error response to a load's miss, an uncached load or an atomic's request
   * - Page fault
     - 13
     - 15
     - Non-canonical address (Sv39: bits 63:39 differ from bit 38; Sv48: bits 63:48 differ from bit 47); no valid leaf; permission failure; A clear; D clear on a store

The tval of a fault is the virtual address of the access. For a split access
whose second part faults, tval is the virtual address of the second part's
first byte (the access address rounded up to the next multiple of 8). An LR
reports load causes, and an SC or AMO reports store causes. Permission checks
follow the RISC-V privileged specification: a load needs R, or X with MXR; a
store needs W; a U page is accessible from U, and from S only with SUM; a page
without U is not accessible from U. A and D are never set by hardware (Svade).

An error response to a committed store cannot be reported precisely. The store
is dropped and ``evt_store_error`` counts it.

Translation
-----------

The DTLB holds 48 translations of 4 KiB, 2 MiB and 1 GiB pages, tagged with
the ASID or marked global. It sends up to four misses to the L2 TLB. Misses to
the same 4 KiB page share one request, and later loads that hit go ahead of the
misses. Misses share a request only when they fall in the same 4 KiB page. A
translation becomes usable two cycles after ``ptw_resp_valid``. A faulting
answer installs nothing. It is kept for the next access to that page, which
takes the fault, and is dropped after 64 cycles if no access claims it.

SFENCE.VMA executes when it is the oldest operation and the store buffer is
empty. The block forwards it to the L2 TLB and waits for ``sfence_done``. In the
cycle of ``sfence_done`` it invalidates the matching DTLB entries, drops every
outstanding miss (a later answer to it is ignored and the waiting loads are
replayed), completes the SFENCE.VMA and requests a flush of every younger
operation. Matching is by address (entries whose page contains the address),
by ASID (entries of that ASID that are not global), by both, or by neither (all
entries). Because the DTLB is cleaned only after the L2 TLB has applied the
fence, a translation that the L2 TLB gave out before applying it cannot survive
the fence. A change of ``satp_mode`` or ``satp_asid`` also drops every
outstanding miss.

A drop also catches a request that waits for ``ptw_req_ready`` or is taken in
the cycle of the drop. Its answer is ignored, and a later miss to its page sends
a new request while the L2 TLB may still hold the first. A flush drops no miss.

Memory ordering
---------------

The block implements RVWMO for one hart.

- A load returns, for each byte, the value of the youngest older store to that
  byte in program order, or the coherent value from the cache when there is no
  such store.
- Stores reach the L1 after commit, from the store buffer. Stores to one byte
  reach it in program order. Stores to different bytes, of one line or of
  different lines, may reach it in any order, except across a fence.
- A fence whose predecessor set contains W and successor set contains W starts
  a new store-buffer epoch. No store drains ahead of an older epoch. A fence
  with W in the predecessor set and R in the successor set completes only when
  the store buffer is empty. FENCE.TSO starts a new epoch. I and O count as R
  and W. FENCE.I drains the store buffer, completes and requests a flush of
  younger operations.
- Loads execute out of order and speculatively, so the block keeps read-read
  order by marking loads. A load that has its data and has not committed is
  marked when its physical line is invalidated by a snoop or evicted from the L1
  (in either alias set), or when an invalidation or eviction of its line meets
  it in the DATA or WB stage of a load pipe. A split load is marked when either
  of its lines is lost, also while its first part waits in the pipe for the
  second. A shared line that the miss handling marks fill-pending for an
  upgrade (the GetM of a store or atomic) counts as lost, because loads miss on
  it from then on and an invalidation that arrives before the GetM is answered
  finds no valid line to take. A snoop that downgrades a line held in E or M
  marks the same loads as an invalidation does. Both rules can only add
  re-executions. An LR
  counts as an older load. Because its address is not compared with the marked
  loads, its completion names the oldest marked load, whatever that load's
  address. A load is exposed while any of
  these older operations has not completed: a load to an overlapping byte (for
  split loads, either part of one overlapping either part of the other), a
  fence whose successor set contains R (or I), or an atomic with aq set. When
  such an operation completes, the block raises a flush request for the oldest
  marked load that it exposed, no later than the operation's own writeback or
  completion, and that load re-executes. A fence whose predecessor set contains
  R completes only after every older load has written back. This gives
  coherent read-read order (CoRR), fence ordering of loads and acquire
  ordering.
- An unmarked load may complete before an older load to the same byte, and a
  marked load that nothing older exposes keeps its value. Both are allowed by
  RVWMO.

Atomics
-------

An LR, SC or AMO executes when its ROB id equals ``oldest_rob_id``, the store
buffer is empty and, for SC and AMO, its data has been issued. Until then the
block holds it. ``nonspec_busy`` is high from the cycle after the atomic starts,
which is before it sends a request outside the block or changes the L1, up to
and including the cycle in which its result appears on the writeback port. An atomic must be naturally aligned and must
address cacheable memory. Otherwise it raises the exception of the table below
and touches nothing.

An LR whose line is not held in E or M sends a GetM. It then reads the line, records the reservation and writes back the value, sign-extended
for LR.W. An SC writes and succeeds only if the reservation is valid, its
physical line is the SC's line and the line is held in E or M. It then writes
back 0, and otherwise writes back 1 (``SC_FAIL_CODE``) and leaves memory
unchanged. An AMO obtains the line in M, reads the old value, writes
``op(old, rs2)`` and writes back the old value, sign-extended for word AMOs.
Word AMOs operate on the 32 bits at the address. MIN and MAX compare signed,
MINU and MAXU unsigned. The aq and rl bits need no action beyond these rules,
because an atomic runs only when every older operation has completed and the
store buffer is empty, and younger loads are exposed to an aq atomic until it
completes.

The reservation is one line address and a valid bit. An LR sets it. It is
cleared by every SC that executes (successful or not, but not one that faults),
by a snoop of either kind to the reserved line, by the eviction of the reserved
line, and by reset. A flush does not clear it. A store from the store buffer to
the reserved line does not clear it.

The lock-out window opens when an LR holds its line in E or M, just before it
reads the line and records the reservation, and lasts ``lsuctrl.LOCKOUT``
cycles (0 opens no window). While it is open the reserved line is not chosen as
a victim and a snoop to it waits. The window closes early at the next SC. An
LR that finds a window open records its reservation but neither restarts nor
extends the window, so a hart spinning on LR cannot hold off another hart's
store. When a window closes, a snoop that waited for it is answered before
another window can open: an LR or AMO does not start while a snoop that a held
line turned away is waiting, and an SC does.

An atomic holds its line against snoops and victim choice from the answer of
the tag probe that finds the line in E or M until its write, and an LR until
its writeback if that comes after the end of the window. An atomic that sent a
GetM holds the line from the MSHR's wakeup, which comes after the line is
installed, not from the grant on the response channel. An SC
that starts while the window on its line is open keeps the line held without a
gap and writes without a new tag probe, because the window has kept the line in
E or M. A snoop or eviction decided before the hold was visible is reported as
a loss of the line up to two cycles after the probe answer or the grant, so the
atomic waits those two cycles before it reads, and a loss in them sends it back
to the tag probe. Outside a window one atomic holds its line for at most 12 cycles
(``ATOMIC_HOLD_BOUND``), counted from the cycle after the probe answer or the
wakeup. A snoop to the line of an atomic therefore waits at
most ``lsuctrl.LOCKOUT`` plus 24 cycles longer than an ordinary snoop (the LR's
hold, the window and the SC's hold), and ``evt_snoop_wait`` counts those
cycles.

.. list-table:: Faults of atomics
   :header-rows: 1

   * - Case
     - LR cause
     - SC and AMO cause
     - tval
   * - Address not a multiple of the size
     - 4
     - 6
     - The address
   * - Page fault in translation (store rules for SC and AMO: W and D needed)
     - 13
     - 15
     - The address
   * - PA in non-cacheable memory, I/O or no region, or PMP denies it
     - 5
     - 7
     - The address
   * - Error response to the atomic's GetS or GetM
     - 5
     - 7
     - The address

The first three rows are found by the address pass, so an SC or AMO reports
them on its completion and again on its writeback, and an LR on its writeback,
which comes on load pipe 0 when the LR is the oldest operation. The last row is
found only when the atomic runs, and is reported on the writeback alone. An SC
sends no request outside the block (it fails when its line is not held), so it
never takes the last row's fault.

SC and AMO entries in the SQ never forward data to younger loads. A younger
load that needs a byte of one waits until the atomic completes, then replays
and reads the L1.

Misaligned accesses
-------------------

A load or store whose bytes cross an 8-byte boundary is split into two parts.
The first part holds the bytes below the boundary and the second part the bytes
above it. Each part is translated, checked against the PMA map and the PMP,
ordered and forwarded on its own, so the parts may lie in different lines and
different pages. A split load takes its pipe for two cycles (``ld_issue_ready``
of that pipe is low in the cycle after the issue) and writes back once, with the
merged value, in t+5 when both parts hit in their predicted ways or are served by
forwarding. In every other case the whole load replays. A split store takes the
store-address pipe for two cycles (``sta_issue_ready`` is low in the cycle after
the issue), occupies one SQ entry and completes in t+4. Its two parts enter the
store buffer as two entries of one epoch. The ordering check and forwarding see
both parts, so a younger load that overlaps either part is checked.

If the first part faults, the access reports the first part's fault. Otherwise
a fault of the second part is reported, with the tval given under `Faults`_. A
faulting split access sends no request on the coherence channels for either
part. The L2 TLB may still be asked to translate a part, because a fault is
only known after its translation. A split access with a part outside cacheable
memory raises an access fault. LR, SC and AMO are never split. They raise
address-misaligned instead.

A split load takes an MSHR only on a pass after both of its parts have been
translated and checked. A split load that misses in the L1 on its first pass
therefore replays once before its miss is sent. If the cycle after a split
load's issue already belongs to a replay on that pipe (``ld_issue_ready`` is
low in that cycle in any case), the load replays as a whole, and its replay
takes two consecutive cycles of the pipe. The wakeup in t+3 is sent only when
the second part has been translated and can still complete in t+5.

A split load in which either part hit in a way other than the predicted one
replays with its parts two cycles apart, the second part entering in t+2, so
that each part can read its correct way a cycle later. The pipe takes no other
load in t+1 and t+2. Such a load sends no wakeup and writes back in t+6, or in
t+7 when its second part again hits in another way. With ``lsuctrl.WAYPRED_EN``
clear every split load that hits takes this path after its first pass.

Each part of a split store forwards its bytes to younger loads as an aligned
store does, matched on the physical word of that part, so a part in another
line or page forwards from there and a load at the same page offset in another
page takes nothing from it. A load that needs bytes of both parts, or of a part
and other stores, takes each byte from the youngest older store that writes it.
A part whose bytes a load needs before the store's data has arrived makes the
load wait and replay when the data arrives. Each part of a split load forwards
on its own. The ordering check of each part can raise a flush request, the
first part's in t+3 and the second part's with the completion in t+4.

A completed split load keeps, for each of its two words, which bytes came from
stores in the SQ, and the oldest of the stores that supplied either word. An
older store that resolves later flushes the load only when a byte it overlaps
did not come from that store or a younger one, as for an aligned load. A byte
taken from the store buffer counts for neither word, because every store in the
store buffer is older than every store in the SQ.

Physical memory attributes
--------------------------

Every physical address is classed by the PMA map, four regions set by the top
parameters. Region i covers ``PMA_BASE[i]`` up to, but not including,
``PMA_LIMIT[i]``, with the class ``PMA_CLASS[i]``: ``PMA_NONE`` (0),
``PMA_MEMORY`` (1), ``PMA_NONCACHEABLE`` (2) or ``PMA_IO`` (3). Regions must
not overlap, and every base and limit must be a multiple of 64 bytes, so a line
never spans two regions. An address in no region, or in a region of class ``PMA_NONE``, is an
access fault. The map is checked on the physical address in the DATA stage of
a load pipe and in the third cycle of the store-address pipe, and adds no
latency.

.. list-table:: Default PMA map
   :header-rows: 1

   * - Region
     - Base
     - Limit
     - Class
   * - 0
     - 0x0000_0000
     - 0x1000_0000
     - Cacheable memory (``PMA_MEMORY``)
   * - 1
     - 0x1000_0000
     - 0x2000_0000
     - Non-idempotent I/O (``PMA_IO``)
   * - 2
     - 0x2000_0000
     - 0x3000_0000
     - Non-cacheable memory (``PMA_NONCACHEABLE``)
   * - 3
     - 0x4000_0000
     - 0x1_0000_0000_0000
     - Cacheable memory

Accesses to non-cacheable memory and I/O never allocate in the L1. They use
``REQ_UNCACHED_READ`` and ``REQ_UNCACHED_WRITE`` with id 24, one at a time,
with ``creq_mask`` selecting the bytes of the access within its aligned 32-byte
block. ``creq_addr`` is the address of the first byte of the access.

A load from I/O executes only when its ROB id equals ``oldest_rob_id`` and the
store buffer holds no older store. It is never executed speculatively and never
twice. ``nonspec_busy`` is high from its request to its writeback. Non-cacheable
memory is idempotent, so a load from it could be executed speculatively and more
than once. This block executes it under the same rule as an I/O load.

Every store older than the oldest load is committed, so the load waits until no
committed store is left in the SQ or the store buffer. An uncached write stays
in the store buffer until its acknowledgement. The load's first pass through its
pipe finds the class in the DATA stage and is cancelled like a miss. The load
then waits in the LQ, sends its read, and writes back on a later pass without a
wakeup, with the value or with the access fault of an error response.

Stores to non-cacheable memory and I/O pass through the SQ and the store buffer
like other stores, but they never coalesce, never forward to a load, and reach
the L2 in program order among themselves, one write each, each waiting for the
acknowledgement of the one before. A FENCE, FENCE.TSO or a fence with W in its
predecessor set orders them with cacheable stores as it orders cacheable
stores. A load from non-cacheable memory or I/O that overlaps an older store
waits until that store has been acknowledged.

An error response to an uncached load is a precise access fault on the load. An
error response to an uncached store arrives after the store has committed. The
store is dropped and ``evt_store_error`` counts it.

Physical memory protection
--------------------------

The block checks every load, store, atomic and each part of a split access
against the 16 PMP entries of ``pmpcfg0``, ``pmpcfg2`` and ``pmpaddr0`` to
``pmpaddr15``, following the RISC-V privileged specification with a
granularity of 4 bytes. The check is made on the physical address as the DTLB
gives it in the TLB stage, and its registered answer is used in the DATA stage
of a load pipe and in the third cycle of the store-address pipe. It adds no
latency.

- The address-matching modes are OFF, TOR, NA4 and NAPOT. Entry 0 in TOR mode
  matches from address 0.
- The lowest-numbered entry that matches any byte of the access decides. If it
  does not cover every byte of the access, the access fails.
- A load needs R and a store, SC or AMO needs W (an AMO or LR needs R as well).
  An M-mode access that the deciding entry covers fully succeeds when the
  entry's L bit is clear, and is checked against R and W when L is set. The
  partial-match rule above applies in M mode too, whatever L is.
- When no entry matches, an M-mode access succeeds and an S-mode or U-mode
  access fails.
- The privilege checked is the effective privilege (``status_mpp`` when
  ``priv`` is M and ``status_mprv`` is set).
- A failed check is an access fault (5 for a load or LR, 7 for a store, SC or
  AMO) with the access's tval.

A PMP write changes the check for accesses that are in the TLB stage from the
second cycle after the write, which are in the DATA stage from the third cycle,
and a change of the privilege inputs changes it for accesses in the TLB stage
from the next cycle. The core flushes younger operations after either, as required
under `Contract with the core`_, so no access that it keeps sees the old rules.

``pmpcfg`` bytes are WARL. A write that would give R=0 and W=1 stores W as 0.
Writes to the configuration byte and the address register of a locked entry
are ignored, and so are writes to ``pmpaddr(i-1)`` while entry i is locked in
TOR mode. The X bit is stored and read back but never checked, because the
block makes no instruction fetches.

Way predictor
-------------

Each load pipe has a way predictor of its own, so that a hit reads a single data
way. A predictor holds a 16-bit partial tag for every way of every L1 set, the
XOR of the 16-bit fields of VA bits 63:13 (bits 28:13, 44:29, 60:45 and 63:61).
The row of a load's set is read in its AG stage and compared in its TLB stage
with the load's partial tag. Only ways that hold a valid line take part, and the
lowest-numbered way that matches is predicted and read. A load without a match
reads no data way in the TLB stage, so it takes the mispredict path if it hits.

Every update goes to both predictors and is seen by lookups from the next
cycle.

.. list-table::
   :header-rows: 1

   * - Update
     - Taken
     - Partial tag written
   * - Fill
     - In the cycle in which the fill writes the line's tag
     - That of the load that allocated the miss into the filled way, or zero
       when the miss was not a load's
   * - Training
     - In the DATA stage of a load with a way mispredict, if every way of its
       row was known in its TLB stage (below). One training is taken per
       cycle, pipe 0 first
     - The load's own into the way it hit

Each predictor keeps its rows in a single-port macro and holds its updates in
a 16-entry buffer until they are written. The buffer is searched in the TLB
stage. A lookup takes a way from the buffer
when the buffer holds it, and from the macro otherwise, but the macro's row
counts only when the macro read the load's set in the cycle before. A way that
neither supplies is not predicted, and a load whose row has such a way does not
train. The macro misses the load's read when the read is skipped because the
fill port is urgent, or when buffered work takes that cycle.

The macro has no write mask, so a buffered row is written whole. An entry that
holds only some ways of its set takes the others from a read of that set,
either a load's read or a fetch of its own, and the read fills only the ways
that the entry does not hold. A set has at most one entry, and an
update for a set that has one merges into it, also in the cycle in which the
entry is written or fetched. An entry that takes an update in its write cycle
stays and is written again. An entry is written, or fetched, in a cycle in
which the pipe does not read. While 8 or more of the 16 entries are taken, a
write or fetch goes ahead of the pipe's read instead. An update for a set
without an entry that finds every entry taken is dropped, and that set may
then mispredict until a training repairs it.

Reset empties the buffers but not the macros, so a lookup after reset can
compare a row written before reset or a power-up value. When you clear
``lsuctrl.WAYPRED_EN``, no load is predicted and no training is taken, while
fills still write their partial tags. The predictor changes only timing, never
a loaded value, because the tag compare in the DATA stage decides the hit and
its way.

Dependence predictor
--------------------

A store-set predictor keeps loads that have caused ordering violations from
running ahead of their stores. A 2,048-entry store-set identifier table (SSIT)
is indexed by a hash of ``dispatch_pc``. A 64-entry last-fetched-store table
(LFST) holds, for each store set, the SQ position of the last store of that set
dispatched and not yet issued with both address and data. A dispatched load
whose set has such a store waits until that store's address and data have both
been issued, then executes and may forward from it. Stores are not ordered
among themselves by the predictor, because the address and data of a store have
no effect outside the block before commit. An older store of the same set that
resolves later is still caught by the ordering check. Only loads and stores
(``KIND_LOAD`` and ``KIND_STORE``) take part.

The SSIT index is the XOR of the 11-bit fields of ``dispatch_pc`` bits 63:1
(bits 11:1, 22:12, 33:23, 44:34, 55:45 and 63:56). The SSIT is read in the
dispatch cycle and the LFST in the next, and the tie of a load to its store is
recorded two cycles after its dispatch. The core's issue of a load is checked
against the tie in its AG stage, which also sees the LFST lookup of that cycle,
so a load issued in the cycle after its dispatch is caught as well. A tied load
is parked. It enters no further stage, makes no DTLB lookup, data read or
wakeup, and is counted by neither ``evt_load_issue`` nor ``evt_load_replay``.
Its bank request of that cycle is still made and can take the bank from the
other pipe. The LQ keeps the address and replays the load once its store is
ready, so a tied load normally makes exactly one pass. The tie is released in
the cycle after the later of these two events: the store's address pass reaches
its third cycle (a+2), and its data is issued (s). A core issue is parked when
its AG cycle is no later than that release cycle, that is when t is no later
than the later of a+3 and s+1. A load also stops waiting when its store faults
or leaves the SQ. A released load is ready for replay from the next cycle and
is then picked as any ready load is, oldest first, so the cycle after the
release is its earliest replay, not a fixed one. A load tied to a split store
is released by the first part's third cycle. It then meets the second part as
any younger load meets an older store that resolves (see `Where requests
meet`_).

The park wins over every other outcome of the AG stage. A tied load that also
loses its bank or its tag port in AG is parked and is not retried in t+1, so
``ld_issue_ready`` of the pipe stays high in t+1 and neither
``evt_bank_conflict`` nor ``evt_load_replay`` counts it. A split load is parked
whole. Its second part makes no request, and the pipe still takes no issue in
t+1, as after every split issue.

A store is written to the LFST in the cycle after its dispatch, so a load
dispatched in any later cycle finds it. A load dispatched in the same cycle
finds a store of its set in an older slot, the youngest such store first. A
lookup gives no tie when the position that it finds is older than the SQ head,
or belongs to a store whose address and data complete in the lookup cycle.
Because the store's third address cycle comes at least two cycles after its
dispatch, its LFST write always lands before the entry is cleared by that
store's completion. A flush clears every LFST entry whose position is at or
after ``flush_sq_tail`` in the flush cycle. A flush in the cycle of an LFST
lookup drops the write of a discarded store and the tie of a discarded load,
and the flush also removes every recorded tie and park of a discarded load, so
no tie reaches an LQ entry that is allocated after the flush. Allocating an LQ
entry clears its tie. ``evt_mdp_wait`` counts a tie in the cycle after its
lookup, so it also counts a load that a flush discards in that cycle.

The predictor trains on every ordering violation: the store that raised the
flush request and the flushed load are put in one set. The violation of a split
store's first part trains as well. It trains in the same way on an in-pipe
replay, when a store's address resolves over a younger load that is in the DATA
stage of a load pipe and overlaps the store's bytes on the physical word, or is
in the WB stage and overlaps them on the word within the page (see `Where
requests meet`_). That load and the store are put in one set, so that the load
waits for the store when it next runs. A pass that has no translation (a DTLB
miss) does not train, nor does a pass in WB that failed its PMP check or is a
part of a split load outside cacheable memory, nor a load that meets the store
in its TLB stage, because it forwards or waits for the data there. The first
part of a split load that is held after its WB stage for its second part
replays when the store resolves over it, but does not train. A split load
trains only through a part that is in the DATA or WB stage in that cycle. Each training is presented in the store's fourth
cycle, and one is taken per cycle: an ordering violation first, then load pipe
0, then load pipe 1, and in one pipe the WB-stage load before the DATA-stage
load. The others of that cycle are not trained.

For each training, if neither the store nor the load has a set, a new set is
allocated (set numbers are handed out in turn, so a new set can take
the number of an old one). If one has a set, the other joins it. If both have
sets, both take the smaller set number. The sets of the store and the load are
those their SSIT entries held at their dispatch.

The SSIT keeps eight sets in each 64-bit row of a single-port macro (bits 10:3
of the index select the row and bits 2:0 the set in it), in three copies, one
per dispatch slot. The macros have no write mask, so each training write is a
read of its row in one cycle and a write of the merged row to all three copies
in the next. Up to four writes wait, and a training whose writes do not fit is
dropped. A training takes effect for loads and stores dispatched from the
cycle after its writes are queued, because a lookup whose entry has
a queued write takes the set of the youngest such write. Any other load or store
dispatched in a write cycle finds no set. In a read cycle the row is read from
the copy of the highest slot that dispatches no load or store, so no lookup is
lost, unless all three slots dispatch loads or stores: the one in slot 2 then
finds no set.

The SSIT and the LFST are cleared every ``lsuctrl.MDP_CLEAR`` times 1,024 cycles
(0 never clears them), and in the cycle after any write to ``lsuctrl``, which
also restarts the interval. A load or store dispatched in that cycle finds no
set. A clear also drops the training writes still queued and restarts the set
numbers, so the first new set after a clear, as after reset, is set 0. A load or
store dispatched before a clear keeps the set it found, and a later violation
trains with that set, so its number can then stand for two unrelated sets.

With ``lsuctrl.MDP_EN`` clear no load is tied and no training is taken, and a
load that was waiting for its store when the bit was cleared replays at once. The predictor changes
only timing, never a loaded value.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two loads to the same address in one cycle on both pipes
     - Both are served. Their order is free
   * - Two loads to one bank, same line (VA bits 63:6)
     - They share the read and both proceed
   * - Two loads to one bank, same set, different lines
     - Both pass the AG stage. Pipe 0 proceeds, and pipe 1 is cancelled in its TLB stage and replays
   * - Two loads to one bank, different sets
     - Pipe 0 proceeds. Pipe 1 loses the bank in the AG stage and is retried in the next cycle
   * - A re-read after a way mispredict and a load in the TLB stage that reads the same bank at another set or way
     - The re-read wins. The load is cancelled and replays
   * - A load and a snoop to one tag set-bank
     - The snoop wins (it claims the ports a cycle ahead). The load replays
   * - A load and a fill or store-buffer write to one bank
     - The load wins, unless the write has waited past its bound. While the urgent fill port holds the loads off, no load is granted a bank, so a load retries once in the next cycle and then replays (see the Flagler-LSU coherence protocol, Fill writes)
   * - A store address resolving while a younger overlapping load is in the TLB stage of a load pipe
     - The load forwards from the store or waits for its data, as if the address had been known a cycle earlier. A load that meets an uncached or faulting store this way waits for it or replays. No flush request
   * - A store address resolving while a younger overlapping load is in the DATA or WB stage, or is the first part of a split load waiting for its second part
     - The load does not write back. Its wakeup is cancelled in the WB stage, and it replays. No flush request. A load in the DATA or WB stage and the store train the dependence predictor, and a held first part does not (see `Dependence predictor`_). A load in the WB stage, or a held first part, is matched against the store one cycle before the store resolves, on the word within the page only, so it also replays for an older store that resolves to an overlapping byte at the same page offset in another page
   * - A store address resolving while a younger overlapping load has completed
     - The load is flushed and re-executes (flush request), unless every overlapping byte came from this store or a younger one in the SQ. A split load is judged on each of its words
   * - A load and an older store with the same address whose data is missing
     - The load waits and replays when the data arrives
   * - A load to a region whose reads are answered with an error, every byte of which an older store in the SQ or store buffer provides
     - The load takes the store's bytes and writes back without a fault, because it sends no Get and an access fault comes only from an error response
   * - A load that the dependence predictor ties to an older store, issued before that store's address and data
     - The load is parked at issue without a pass and replays once both have arrived (see `Dependence predictor`_)
   * - A tied load that loses its bank or tag port in AG
     - The load is parked. It is not retried, and no bank conflict is counted
   * - A flush and an LFST write or lookup in the same cycle
     - The write of a discarded store and the tie of a discarded load are dropped, and every LFST entry at or after ``flush_sq_tail`` is cleared
   * - A load and a store of its set dispatched in one cycle
     - The load is tied to the store when the store is in an older slot
   * - Two misses to one line
     - One MSHR. Both loads wait on it
   * - A miss to a line whose alias (other value of VA bit 12) is in the L1
     - No request. The load replays with the alias index and hits
   * - A miss while all MSHRs are busy
     - The oldest load that waits in the LQ for an MSHR in the cycle one frees receives it. A load in a pipe pass in that cycle does not wait, so a younger waiting load can take it
   * - A store-buffer GetM and load misses asking for MSHRs in one cycle
     - The GetM takes the first free MSHR, so the next MSHR to free goes to the
       store buffer while it asks. Only a load already accepted for the direct
       hand-over goes first. Loads may otherwise hold every MSHR, and the store
       buffer may have several GetMs in flight. This cannot deadlock, because a
       load's MSHR finishes on the L2's answer alone (Flagler-LSU coherence
       protocol, MSHR allocation)
   * - A snoop to a line in a writeback entry
     - Answered from the writeback entry with data
   * - A snoop's tag probe of a set pair and a store-buffer merge write in its reserved slot on that pair
     - The merge write goes ahead. A probe answer in the slot's cycle or the cycle before reports the merged line as locked, and the snoop probes again
   * - A store-buffer tag probe that finds its line absent while a load's MSHR for the line waits to install it
     - The entry's GetM waits until that MSHR frees. The GetM's MSHR then finds the line installed and gives it to the store buffer without a request, or sends the upgrade for a line in S
   * - A snoop to a line held in E and a store-buffer or atomic write to that line
     - A write taken before the snoop's tag probe is answered makes the line M, and the snoop is answered with data. A later write waits until the snoop has written the line state, and the snoop is answered with ``SRESP_ACK``
   * - A Get for a line whose PutM is pending
     - Sent only after the Put acknowledgement
   * - A flush and a load writeback in the same cycle
     - The writeback is suppressed if the load is discarded
   * - A flush and a dispatch in the same cycle
     - Not allowed (the core never does it)
   * - A snoop to the reserved line while the lock-out window is open
     - The snoop waits until the window closes, then is answered before another window can open
   * - A snoop to the line of an atomic between the tag probe that finds the line in E or M and its write (its writeback for an LR)
     - The snoop waits for the write
   * - An LR or AMO that can start while a snoop turned away by a held line waits
     - The LR or AMO waits until that snoop has been answered. An SC does not wait
   * - An invalidation or eviction of a line in the same cycle as a load of that line in the DATA or WB stage
     - The load is marked if it completes with data read before the invalidation, and misses if it reads after it
   * - A loss of a line, a store-buffer entry owning it, a pending fill of it and the reservation in one cycle
     - One broadcast of the loss reaches every queue in the same cycle: the store buffer drops ownership, the MSHR marks its probe answer stale, the reservation clears and the LQ marks its loads a cycle later
   * - An upgrade of a shared line that completed, uncommitted loads read
     - The loads are marked two cycles after the line is marked fill-pending, as for an invalidation. The store buffer, the MSHRs and the reservation are not told, because the hart keeps the line. A victim take waits for the cycle after the mark
   * - An invalidation of a line that a completed, uncommitted load read, while an older load to an overlapping byte has not completed
     - The younger load is flushed (flush request) and re-executes
   * - An I/O load and an older store in the store buffer
     - The load waits until the store buffer holds no older store
   * - Two uncached stores
     - Sent in program order, the second after the acknowledgement of the first
   * - An uncached store, a fence with W in both sets, then a cacheable store
     - The cacheable store reaches the L1 only after the uncached store's acknowledgement
   * - An uncached request and a Get or PutM ready in the same cycle
     - The uncached request is sent first, except between the two beats of a PutM
   * - Two split-access parts to one bank in one cycle
     - They cannot meet, because the parts of one access take consecutive cycles
   * - A split load issued by the core in a cycle whose next cycle a replay has already claimed
     - The load replays as a whole, and its replay takes two consecutive cycles
   * - A load and an older split store that overlaps either part
     - The load forwards from that part as from an aligned store, or waits for the store's data
   * - Reset and any traffic
     - Reset wins. Everything in flight is dropped, and the L2 and L2 TLB drop their side

Registers
---------

The block implements these CSRs on the CSR port. Their addresses and fields are
also listed in the register header ``sw/flg_lsu_regs.h``.

.. list-table::
   :header-rows: 1

   * - Register
     - Address
     - Reset
     - Description
   * - ``pmpcfg0``
     - 0x3A0
     - 0
     - PMP configuration of entries 0 to 7
   * - ``pmpcfg2``
     - 0x3A2
     - 0
     - PMP configuration of entries 8 to 15
   * - ``pmpaddr0`` to ``pmpaddr15``
     - 0x3B0 to 0x3BF
     - 0
     - PMP addresses
   * - ``lsuctrl``
     - 0x7C0
     - see below
     - Block control

.. list-table:: lsuctrl fields
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 7:0
     - ``LOCKOUT``
     - 64
     - LR lock-out window in cycles
   * - 15:8
     - ``MDP_CLEAR``
     - 16
     - Dependence predictor clear interval, in units of 1,024 cycles
   * - 16
     - ``WAYPRED_EN``
     - 1
     - Way predictor enable. When clear, every hit takes the mispredict path
   * - 17
     - ``MDP_EN``
     - 1
     - Dependence predictor enable

Bits that no field names (``lsuctrl`` bits 63:18, bits 6:5 of each ``pmpcfg``
byte) read as zero and ignore writes. The PMP registers are checked as described
under `Physical memory protection`_.
