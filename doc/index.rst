yellowwood-mma
==============

yellowwood-mma is the matrix multiply-accumulate unit of a compute tile. It
is described in five documents.

* `Interface <interface.rst>`_ specifies what is seen at the ports and
  registers.
* `Architecture <architecture.rst>`_ describes the units, their pipelines
  and the memories.
* `Numerics <numerics.rst>`_ gives the fused step and the epilogue
  arithmetic to the bit.
* `Verification <verification.rst>`_ covers the reference model, the tests,
  the proofs and the measured targets.
* `Design review <design_review.rst>`_ lists the faults found in review,
  their fixes and the tests that cover them.
