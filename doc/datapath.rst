Datapath arithmetic
===================

This document gives the exact arithmetic of every unit, in the order of the
pipeline. Together with :doc:`interface` it defines the bit-exact model.
Unless a section says otherwise, ``>>>`` is an arithmetic shift right that
rounds towards minus infinity, ``round(x / 2^k)`` adds ``2^(k-1)`` before the
shift, and ``sat_w(x)`` clips to the range of a ``w``-bit two's complement
number.

.. include:: datapath/ingress.rst

.. include:: datapath/mf.rst

.. include:: datapath/interp.rst

.. include:: datapath/ted.rst

.. include:: datapath/cpr.rst

.. include:: datapath/demap.rst

.. include:: datapath/ctx.rst
