Surabaya-HN home node
=====================

Surabaya-HN is the sliced directory home node of a 128-core socket built
from 64 two-core clusters. Every coherent miss, writeback, I/O write and
atomic in the socket is ordered at one of up to eight home slices, chosen by
a hash of the line address. Each slice keeps an inclusive snoop filter,
snoops the clusters that must act, reads and writes memory over AXI4, and
answers the requester over a four-channel credited fabric link. The same RTL
is built as the large build (64 clusters, 128 trackers and 8,192 filter sets
a slice) and the small build (8 clusters, 48 trackers and 1,024 sets).

.. toctree::
   :maxdepth: 2

   interface
   protocol
   microarchitecture
   testplan
   design_review
