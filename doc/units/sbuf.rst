Shared buffer (cs_sbuf)
=======================

The shared buffer holds the payload of every TLP that carries more than one
dword of data, in cells of 64 bytes. It has 32 single-port banks
(``CS_SB_BANKS``) of ``CELLS_PER_BANK`` rows. A row holds the 512 data bits of
a cell and eight (72,64) SECDED check bytes, one per 64-bit word. Each bank sits
behind ``cs_ram_sp``. A cell is addressed as ``{bank, row}`` in 12 bits. The
row field keeps its 7 bits in builds with fewer rows per bank, and the upper
rows are then never allocated.

There are ``NUM_SLOTS + 4`` cell writers and as many cell readers, numbered as
in the unit interfaces (two per upstream port, one per slot). The free ports
of the ordering queues use the writer numbering, so writer, reader and free
port ``i`` all belong to the same port.

Parameters
----------

==============  =======  ===================================================
parameter       default  meaning
==============  =======  ===================================================
NUM_SLOTS       8        downstream slots
CELLS_PER_BANK  128      rows per bank
RESV_UP_P       88       cells reserved for each upstream port, posted
RESV_UP_NP      32       the same, non-posted
RESV_UP_CPL     88       the same, completions
RESV_DS_P       44       cells reserved for each slot, posted
RESV_DS_NP      16       the same, non-posted
RESV_DS_CPL     44       the same, completions
==============  =======  ===================================================

The default reservations are min(D, ceil((D + 3H)/4)) for the credit manager's
reserved header and data credits (32/256, 32/32 and 32/256 on an upstream
port, 16/128, 16/16 and 16/128 on a slot). With 4,096 cells they leave a
shared pool of 2,848 cells.

Pipeline
--------

======  ======================================  ===========================
cycle   read                                    write
======  ======================================  ===========================
g       request, bank arbitration,
        ``sb_egr_rd_gnt``
g+1     granted row registered per bank         request, allocation
g+2     bank read                               ``sb_ing_wr_gnt``, data
                                                encoded, bank write
g+3     reader selects its bank, SECDED
        correction, parity generation
g+4     ``sb_egr_rd_valid`` with data
        (``CS_SB_RD_LAT``)
======  ======================================  ===========================

A read is arbitrated two cycles before its bank access and a write is
allocated one cycle before. The allocator of cycle g+1 sees the registered
read grants of cycle g, so no bank is written and read in the same cycle and
neither decision sits in the access cycle.

Read arbitration
----------------

Each bank grants at most one reader per cycle. The readers that ask for a bank
are served round robin, starting after the last winner of that bank. The grant
is combinational on the request, which the egress drives from a register.
Data returns in grant order per reader.

Write allocation
----------------

A bank can take a write when it has a free cell and no read granted for the
same access cycle. Each writer owns a rotating home set of banks: bank b
belongs to writer (b + n) mod W in cycle n, where W is the number of writers,
so every writer owns two or three banks in a cycle and the sets are disjoint.
A writer takes, in this order of preference:

#. a home bank outside ``ing_sb_wr_excl``;
#. a bank of its partner writer (index + W/2) outside ``excl``, if the partner
   does not request in this cycle;
#. a home bank inside ``excl``;
#. a partner bank inside ``excl``.

The last two are allowed only if the writer was refused in the previous cycle
or no bank outside ``excl`` has a free cell. The lowest bank of the chosen set
and the ready row of that bank (see below) are granted.

The home set of a writer holds one bank in each group of twelve banks (0 to
11, 12 to 23, 24 to 31), so the choice is made over at most three home slots
and three slots of the partner, and the chosen slot selects its bank from the
rotating home mask. The writer of each bank is passed to the bank as an index,
and the bank's write data is selected by it.

The allocator's rule is that a writer is never refused while a bank of its
home set can take a write. A home bank in ``excl`` counts only in a cycle that
follows a refusal of the writer. It is not a full matching, so a writer can be
refused while a bank of another writer's set, which that writer does not
take, is free. Such a writer is granted in one of the next cycles, when the
rotation brings that bank into its own set.

The rotation moves the home set by one bank per cycle, so a writer that writes
the cells of one TLP in consecutive cycles lands each of up to 12 cells in a
different bank without help from ``excl``. The ``excl`` mask covers TLPs whose
cells are written with gaps. Distinct banks are a preference. A writer is
never refused because its only free banks hold cells of its own TLP, because
the fallback opens them after one refused cycle. Since every bank passes
through every home set within W cycles, a writer that requests while some bank
has a free cell is granted within W cycles, less the cycles in which reads
hold that bank.

Free lists
----------

Each bank keeps one free row ready in a register and the other free rows as a
bitmap, with a count of both. A grant takes the ready row. In the same cycle
the lowest row of the bitmap is found by a prefix OR and moved to the ready
register if the bank was taken or had no ready row, so the grant only selects
between two prepared rows. Frees are registered for one cycle and then set
their rows in the bitmap. A freed cell can therefore be allocated three cycles
after ``voq_sb_free_valid``, or four when its bank had no free cell at all.
The bitmaps are set to all free by the reset, the first ready rows are loaded
in the first cycle after it, and ``sb_init_done`` rises in that cycle. The data
link layers hold DL_Inactive until it is high, and no writer is granted before
it.

Error protection
----------------

Each writer checks the even parity of every dword of its cell. A cell with a
parity error is written with the check byte of every word inverted in two bits
(``CS_SB_POISON_CHECK``), which every later read decodes as uncorrectable, and
an uncorrectable internal error event is raised. On read, single-bit errors
are corrected and double-bit errors are flagged on ``sb_egr_rd_uncorr`` with
the data. Parity toward the egress is computed on the corrected data.

========================  =====================================================
event bit                 raised for
========================  =====================================================
``CS_EVT_SECDED_SBE``     a read with a corrected error, any reader
``CS_EVT_COR_INTERNAL``   the same
``CS_EVT_SECDED_DBE``     a read with an uncorrectable error
``CS_EVT_UNC_INTERNAL``   an uncorrectable read, or a write with a parity error
========================  =====================================================

Occupancy and the shared pool
-----------------------------

A counter per ingress port and class counts the cells in use: granted writes
of that port and class, less the frees that name the class. A cell written in
the grant cycle n is counted from cycle n+1, a free is uncounted in the cycle
after ``voq_sb_free_valid``. The pool count follows one cycle later.

Cells beyond all reservations form the shared pool. The cells of a port and
class that exceed its reservation are taken from the pool, and
``sb_cred_pool_free`` is the pool size less all such cells. The buffer never
refuses a write for reservation reasons. The credit manager keeps the
advertised credits inside the reservation plus what it borrows from the pool.

Added ports
-----------

==================  =============================  ===========================
signal              width                          meaning
==================  =============================  ===========================
sb_init_done        1                              free lists are ready
sb_cred_used        (NUM_SLOTS+2)*3*CS_SB_CNT_W    cells in use, port p class
                                                   c at slice 3p+c (MGMT has no
                                                   cells and no slice)
sb_cred_pool_free   CS_SB_CNT_W                    free cells of the pool
sb_err_evt          CS_EVT_W                       error event pulses
sb_sbe_count        CS_SB_ERRCNT_W                 corrected reads, running
                                                   total, wrapping
sb_dbe_count        CS_SB_ERRCNT_W                 uncorrectable reads, running
                                                   total, wrapping
==================  =============================  ===========================

Verification
------------

The testbench in dv/unit/sbuf drives every writer, reader and free port from
one per-cycle loop against a model of cell contents and occupancy, with the
bound checker ``cs_sbuf_chk`` (no cell allocated or freed twice, free counts
conserved, no bank read and written in one cycle, grant and data latency).
All tests run from one build. The random runs take 1,500 cycles per phase, and
the environment variable ``SBUF_CYCLES`` shortens them.

=========================  =====================================================
test                       what it shows
=========================  =====================================================
random_traffic             random TLPs, reads and frees, a reset in mid-traffic
                           and a write request in the first cycle after it
fairness                   twelve readers on one bank get equal grants, writers
                           under full load wait at most four cycles
x16_read_rate              two readers of one x16 egress reading 512-byte TLPs
                           placed by the allocator, under full background
                           traffic, must reach 1.23 cells per cycle
secded_injection           single-bit errors in data and check bits are
                           corrected and counted, a double-bit error is flagged,
                           a write parity error poisons the cell
reservation_exhaustion     the pool is taken by one slot, then every other port
                           writes its whole credit allowance of 8-byte posted
                           writes and completions with no frees, and nothing is
                           refused for more than 16 cycles
full_rate_writers          twelve writers ask in every cycle for 512-byte TLPs
                           while twelve readers keep the banks busy, and no
                           writer is refused while a bank of its home set,
                           outside its TLP's banks unless it was refused the
                           cycle before, has a free cell and no read
overflow_to_pool           every port and class writes two cells past its
                           reservation, and the pool count drops by exactly
                           those cells and recovers after the frees
clean_reads_after_reset    reads right after reset with no error injected count
                           no corrected or uncorrectable error
=========================  =====================================================

Results
-------

Measured on the default build (8 slots, 128 rows per bank) with the seeds of
the testbench.

=========================================  ===========  =================
figure                                     target       measured
=========================================  ===========  =================
read rate of the two readers of one x16    1.23 cells   1.59 cells per
egress, 512-byte TLPs, full background     per cycle    cycle
reader grants on one contended bank        equal        30 each, 12
                                                        readers
longest writer wait, all writers asking    4 cycles     1 cycle
longest writer wait, buffer full           16 cycles    4 cycles
writer requests refused while a home bank  none         none of 2,868
could take the write, twelve writers
and twelve readers busy
writer requests refused while only a bank  no target    126 of 2,868
of another writer was free, same run                    (4.4%)
=========================================  ===========  =================

The last row is the cost of the rotating home sets against a full matching.
Both figures come from ``full_rate_writers``, which fails on any refusal of
the first kind.
