Datapath arithmetic
===================

This document gives the arithmetic of every step of the Hoima-DEMOD chain, bit for bit, so that
you can write a bit-true model of the block from it. The sample-rate section (front end and timing
recovery) is indexed by input sample. Everything after the equalizer input is indexed by symbol, and
every loop in that part closes with a delay fixed in symbols, so the output depends only on the
symbol sequence and never on the number of idle cycles between symbols.

Common conventions:

* Values are two's complement unless a field is marked unsigned.
* ``sat(x, w)`` clamps ``x`` to the range of a signed ``w``-bit value, ``-2^(w-1)`` to ``2^(w-1) - 1``.
* ``x >> s`` is an arithmetic shift, which rounds toward minus infinity.
* ``rnd(x, s)`` is ``(x + 2^(s-1)) >> s``, which rounds half up.
* The symbol count starts at 0 with the first symbol after either reset.

.. include:: datapath/front.rst
.. include:: datapath/timing.rst
.. include:: datapath/feq.rst
.. include:: datapath/adapt.rst
.. include:: datapath/carrier.rst
.. include:: datapath/dfe.rst
.. include:: datapath/slicer.rst
.. include:: datapath/acq.rst
.. include:: datapath/out.rst
.. include:: datapath/accuracy.rst
.. include:: datapath/mon.rst
.. include:: datapath/pwr.rst
