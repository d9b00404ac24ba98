==========
Hutton-NPU
==========

Hutton-NPU is a row-stationary INT8 inference engine with 512 multipliers in
16 clusters, a 128 KiB global buffer, a descriptor-ring command processor,
a 128-bit AXI4 manager port and a 32-bit AXI4-Lite register port. These
documents describe the block.

* `Block specification <spec.html>`_ covers the design and its behaviour.
* `Interface specification <interface.html>`_ gives the ports, registers and
  memory formats.
* `Design review <design_review.html>`_ lists the failing cases found in
  review and their fixes.
* `Verification plan <verification.html>`_ lists the tests and cover points.

You build the HTML pages from the reStructuredText sources with any docutils
front end, for example ``rst2html.py doc/spec.rst spec.html``.
