============
Adularia-HTM
============

Adularia-HTM (``adl_l1``) is a 32 KiB, 8-way, 64-byte-line non-blocking L1
data cache controller for one core of a many-core server processor. It keeps
MESI coherence with an inclusive L2 home node over credited channels, has 8
MSHRs and an 8-entry merging store buffer, accepts one load and one store per
cycle, and is built to add best-effort hardware transactions whose read and
write sets live in the cache. Two builds come from one configuration struct:
adl-base, and adl-sig with a read-set signature.

* `Interface <interface.rst>`__ specifies the ports, messages, ordering rules
  and registers.
* `Microarchitecture <microarchitecture.rst>`__ describes the units, pipelines
  and arrays.
* `Unit interfaces <unit_interfaces.rst>`__ gives the signal-level contract
  between the units.
* `Protocol model <protocol_model.rst>`__ describes the model-checked fabric
  protocol.
* `Verification plan <verification_plan.rst>`__ lists the testbench, tests,
  cover points, the random transactional mix and the targets.
* `Design review <design_review.rst>`__ keeps the faults found in the plan and
  their fixes.
