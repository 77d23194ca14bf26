Host port
=========

``vtr_host_port`` is the AXI4 master shared by three read clients (descriptor
fetch, payload reads, page walks) and three write clients (placement, CQEs,
interrupt messages). It moves one R beat and one W beat per cycle.

Reads
-----

- Each read takes a tag as its ARID. Tags 0 and 1 are held for descriptor
  fetch, 2 and 3 for page walks, and the rest form the shared pool.
  Descriptor and walk reads use their own tags first and then the shared
  pool. Payload reads use only the shared pool.
- A descriptor or walk read is granted only while its client's R buffer has
  room for all of its beats (32 beats for descriptors, 32 for walks), so a
  client that is slow to take its data never holds the shared R channel.
  The walk buffer has one beat for each of the walker's 32 walks.
- The pool chosen for a granted read is held while it waits for the AR
  slice, so a reserve tag freed meanwhile cannot change the ARID under it.
- A read covers at most four beats. A client keeps ``addr[5:0] + bytes`` at
  or below 256 and never crosses 4 KiB.
- R beats are routed by tag to the client that asked, with its cookie. The
  tag is freed when its last beat is taken.
- The initialization sweep loads every tag into its free list, one a cycle.
  A tag moves on only when its list takes it, because the lists hold ready
  low in the first cycle after reset.

Writes
------

- AW requests are arbitrated round robin. The client of each accepted AW
  goes into a 16-entry order FIFO, and W beats are taken from the clients in
  that order. W may reach the bus before its AW.
- The write ID is the client (0 placement, 1 CQE, 2 message). B responses
  are routed by ID.

Ports
-----

The port list is in ``rtl/host_port/vtr_host_port.v`` and follows
``doc/interface.rst`` on the AXI side.

Rules for verification
----------------------

- Every burst is aligned to 64 bytes and stays within 4 KiB. Reads are at
  most four beats.
- ARIDs in flight are distinct, and a payload read never holds a reserved
  tag.
- From the first rising edge of ``clk`` at which ``rst`` is high until it
  falls every valid and ready output is low, and nothing is accepted before
  ``init_done``.
