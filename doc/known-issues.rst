============
Known issues
============

Failing tests, missed targets and features not yet built, a line and a reason each.

Features not yet built
======================

* ``make coverage``, ``make formal`` and ``make mutants`` do not exist yet: they follow once every unit
  runs at the top level and is signed off there.
* ``make pnr`` (the OpenROAD flow on ASAP7 at 400 MHz, slow and fast corners) has not been set up or run;
  the 400 MHz figure is not measured.
