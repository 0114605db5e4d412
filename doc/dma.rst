Bus manager (ipk_dma)
=====================

ipk_dma is the AXI4 manager of the block, with 64-bit data and 40-bit addresses.
ipk_sched is its only client. Reads and writes have separate command ports and
run through separate engines, so a result write never waits behind an operand
fetch. Each engine first checks a command against its context's address
window, then cuts it into INCR bursts of size 3 with at most 16 beats that
never cross a 4 KiB boundary, and issues one burst a cycle.

The read engine has eight slots, and a burst takes a slot when its address is
issued. The slot number is the burst's ARID, so the interconnect may return
bursts in any order AXI4 allows. Every slot owns a 16-word row of a 129 x 64
two-port buffer (``ipk_ram_2p``, the same 256-row macro as 128 x 64), and beats
are written into the row of their RID as they arrive. The extra row stays zero
(see `Clearing read data`_). The buffer is drained in slot order, so each command's data
reaches the client in order and commands finish in the order they were given.
Because the row is reserved before the address goes out, ``m_axi_rready`` is
always high and a slow client never stalls the interconnect.

The write engine issues AW as soon as a burst is split. The client's data goes
into a 32-beat buffer, and a burst starts on W only when all of its beats are
in the buffer, so ``m_axi_wvalid`` never drops inside a burst however the
client paces its data. The buffer holds two full bursts, so the next burst
fills while the current one drains. Every write uses AWID 0, so
responses return in burst order and a queue of burst records finds each
command's last response. At most eight write bursts wait for a response.

Client ports
------------

.. csv-table:: Client ports
   :header: "Port", "Dir", "Type", "Description"
   :widths: 18, 5, 20, 50

   "windows_i", "in", "dma_window_t [16]", "Window of each context, from the context registers"
   "rd_cmd_valid_i, rd_cmd_ready_o", "", "", "Read command handshake"
   "rd_cmd_i", "in", "dma_cmd_t", "Read command"
   "rd_data_valid_o, rd_data_ready_i", "", "", "Read data handshake"
   "rd_data_o", "out", "dma_rd_data_t", "One read beat"
   "wr_cmd_valid_i, wr_cmd_ready_o", "", "", "Write command handshake"
   "wr_cmd_i", "in", "dma_cmd_t", "Write command"
   "wr_data_valid_i, wr_data_ready_o", "", "", "Write data handshake"
   "wr_data_i", "in", "dma_wr_data_t", "One write beat"
   "wr_rsp_valid_o, wr_rsp_ready_i", "", "", "Write completion handshake"
   "wr_rsp_o", "out", "dma_wr_rsp_t", "Completion of one write command"

The AXI ports are the ``m_axi_*`` ports of the interface specification. ARID
is the slot number (0 to 7), AWID is 0, the cache field is 4'b0010, the
protection field is 3'b000 and every strobe is set.

.. csv-table:: Command and beat fields
   :header: "Struct", "Field", "Description"
   :widths: 16, 12, 60

   "dma_cmd_t", "addr", "Byte address, 8-byte aligned"
   "", "words", "Number of 64-bit words, 1 to 128"
   "", "context_id", "Context whose window applies"
   "", "tag", "Returned with the data or the completion"
   "dma_rd_data_t", "data", "Word, or 0 on a bounds beat"
   "", "tag", "Tag of the command"
   "", "last", "Last beat of the command"
   "", "error", "Set from the first failing beat of the command through its last beat"
   "", "bounds", "The command was stopped by its window"
   "", "error_addr", "Start address of the first failing burst, valid with error"
   "dma_wr_data_t", "data, last", "Word, and last word of the command"
   "dma_wr_rsp_t", "tag", "Tag of the command"
   "", "error", "Some burst failed, or the window stopped the command"
   "", "bounds", "The command was stopped by its window"
   "", "error_addr", "Start address of the first failing burst, valid with error"

A read command returns exactly ``words`` beats when it passes its checks, even
when some of them carry SLVERR or DECERR. A write command sends exactly
``words`` beats on ``wr_data_i``, whatever happens to it, and gets exactly one
completion. The completion of a good write comes only after the response of
its last burst.

Window checks
-------------

A window is the byte range [base, limit), as the context registers define it.
A command of N words at address A passes when N is 1 to 128, A is 8-byte
aligned, base <= A and A + 8 N <= limit, with the sum taken in 41 bits so that a
range that wraps past 2^40 fails. A command that fails issues nothing.

Before each burst the engine checks the rest of the command again, from the
burst's address to the command's end, against the window as it is in that
cycle. If software has narrowed the window in the meantime, the rest of the
command is dropped and no further address goes out. For example, a 128-word
read whose window shrinks to 64 bytes past its start while the first burst
waits for ARREADY returns the 16 beats of that burst and then one bounds beat.
Bursts already issued always complete.

A command stopped by its window ends like this:

* A read returns one extra beat with ``last``, ``error`` and ``bounds`` set and
  data 0, after the beats of any bursts already issued.
* A write still takes all of its data beats from the client and drops the
  ones that were never issued. Its completion has ``error`` and ``bounds`` set,
  and it comes after the responses of the bursts already issued. It can come
  before the client has sent the dropped beats.

Bus errors
----------

SLVERR and DECERR mark the command as failed. OKAY and EXOKAY are success. The
engines still accept every beat and every response that is owed, so the
interconnect always sees complete transactions. On reads the error flag is
sticky from the first failing beat to the last beat of the command, so the
client only needs to look at the last beat. ``error_addr`` names the burst that
failed first, which is what the error capture registers report.

Clearing read data
------------------

Operands can be secret scalars, so a word is not left in the read path after
the client has taken it. Three places hold read words, and each is cleared
as follows.

.. csv-table:: Read words after they have been taken
   :header: "Place", "Cleared", "Delay"
   :widths: 22, 50, 28

   "Output queue (4 entries, flip-flops)", "The entry's data is zeroed when the client takes it", "None"
   "Buffer read register (``u_buffer.read_data_o``)", "The first cycle with no drain reads the zero row", "One cycle after the last drain"
   "Buffer rows", "A drained row is zeroed one word a cycle in cycles without an R beat, in slot order", "Up to 16 quiet cycles a row"

The buffer RAM has one write port and one read port, and at one beat a cycle
both are in use, the write port by R beats and the read port by the drain.
A drained word therefore cannot be cleared as it leaves without a third port.
We zero drained rows through the write port whenever no R beat arrives, and
the eight rows take at most 128 quiet cycles. If every row is in use or
waiting to be zeroed, the next burst takes the oldest waiting row as it is,
because its beats overwrite the row and the row is zeroed after its next
drain. Allocation therefore never waits for the scrub, and the read path keeps
its rate and latency. Under a long unbroken stream of R beats a drained word
can stay in its row until a later burst overwrites it or the stream pauses.
Reset marks all eight rows, because the RAM keeps its contents through reset,
and writes the zero row in the first cycle after reset, before any AR can be
issued.

``make test-dma`` checks after each phase that, once the bus has been quiet
for 136 cycles, every buffer row, the read register and every output entry is
zero.
The assertions of ``ipk_dma_rd`` check that rows waiting for the scrub never
overlap rows in use, that an output entry holds zero data once taken, and that
a read of the zero row returns zero.

A secret word still passes through all three places in the clear on its way to
the client. ``make test-top-key-watch`` fails on any register that holds a
word of a secret scalar or key in any cycle, so it finds the word there, and
it is a listed known issue. Only a read path that carries the words masked
would pass it, and none is built.

Throughput
----------

The splitter produces one burst a cycle, and an address issues while fewer than
eight read slots are in use, whatever the state of earlier commands. A
128-word aligned read therefore issues its eight ARs on eight consecutive
cycles when ARREADY stays high, and a series of short reads keeps eight bursts
outstanding. test-dma checks both, and checks that a 128-word read reaches
the client in 128 consecutive cycles when R and the client never stall. A read beat passes through the buffer, a
read register and the output queue, so it reaches the client three cycles
after it is taken from the bus, and the path runs at one beat a cycle.

Reset
-----

Every valid output to the bus and both ready outputs (``m_axi_rready``,
``m_axi_bready``) are low while ``rst_ni`` is low, and every command, slot and
queue is emptied. The unit starts clean after reset and accepts a command from
its second cycle. A burst that was in flight is abandoned, so the interconnect
and the memory must be reset together with the block.

Verification
------------

test-dma (dv/dma) runs the unit against an AXI memory model with random
ready and valid on every channel, random latency per burst, read data of
different IDs returned out of order and interleaved, and SLVERR and DECERR on
fixed 64-byte lines. Expected bursts and data come from the testbench's own
model of the window rule and the split rule. The test includes both window edges,
empty windows, address wrap past 2^40, misaligned and zero-length commands, a
window that shrinks under a read and under a write, eight reads outstanding,
back-to-back issue, and a reset in mid-traffic followed by commands raised in
the first cycle after reset.

The port rules, the read order and the window rule are also properties. They
are concurrent assertions at the end of the unit's modules, so test-dma and
every top-level test check them, and ``make formal-dma`` proves them with
SymbiYosys at full size, the AR side without a bound and the rest to a depth
of 10 or 12 cycles (see the formal document). These depths reach several
bursts in flight and a shrinking window, but neither eight bursts outstanding
nor a full 16-beat write burst. test-dma runs both, and the limit is a listed
known issue.

CI runs these targets in ``make test`` and ``make formal``, and all of them
passed in the clean-clone CI run that the README reports.
