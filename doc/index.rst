Wicklow-RC
==========

Wicklow-RC is a radiation-tolerant PCI Express root complex with eight Gen3 x4
root ports and a host port, joined by a nine-port input-queued cell crossbar
under an FSA-M scheduler, running at 384 MHz on ASAP7. This manual describes
the block as delivered.

Specification
-------------

* `Overview <overview.rst>`_
* `Interface specification <interface.rst>`_
* `Errors and containment <errors.rst>`_

Microarchitecture
-----------------

* `Data link layer: protocol and models <dll.rst>`_
* `Data link layer: pipelines <dll_rtl.rst>`_
* `Ingress transaction layer <ingress.rst>`_
* `Cell switching: VOQ store and ordering engine <switch.rst>`_
* `Scheduler <sched.rst>`_
* `Crossbar and reassembly <reasm.rst>`_
* `Egress transaction layer <egress.rst>`_
* `Host port <host.rst>`_
* `Completion tracker <tracker.rst>`_
* `Configuration space and registers <cfg.rst>`_
* `Containment unit <contain.rst>`_
* `Scrubber <scrub.rst>`_
* `Primitives <prim.rst>`_
* `Synthesis and timing <synthesis.rst>`_

Verification
------------

* `Test plan <test_plan.rst>`_
* `Link partner models <partner.rst>`_
* `Design review <design_review.rst>`_

The register header for software is ``sw/wk_rc_regs.h``.
