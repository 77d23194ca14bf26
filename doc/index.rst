Vettore-RNIC
============

Vettore-RNIC is a 100 Gb/s reliable RDMA transport for 4,096 connections,
placed between a 512-bit AXI4 host port and an Ethernet MAC. It places data
out of order straight into host memory, retransmits selectively from SACK
bitmaps and paces every connection to a peak, an average and a burst.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   layout
   design_review
   verification
   models
   known_issues
