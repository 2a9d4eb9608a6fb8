Velankanni-HN
=============

The Velankanni-HN is the coherence home agent and 131,072-entry sparse probe
filter for one DDR5 sub-channel of a server processor with two to eight
sockets. It serves eight socket ports (the on-die mesh and seven links), keeps
128 transactions in flight, and moves one 64-byte line per cycle to and from
memory over AXI4. Probing is broadcast, directed by the probe filter, or in
warm-up between the two, and the mode, enabled ways, sockets and address map
can change while traffic runs.

The interface specification is the authority for verification. The
microarchitecture describes how the units meet it, the design review lists
the cases that shaped the design, and the protocol model check gives what
the models of the socket protocol and the probe-filter pipeline cover and
found.

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   design_review
   model_check
   formal
