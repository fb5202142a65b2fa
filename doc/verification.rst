Martigny-TF verification
========================

The reference is a transaction-level model in Python (``model/``), written
from the interface specification and the architecture notes. It takes a
stimulus file and gives the output beats that the chip must send. The
SystemVerilog testbench replays the same stimulus file into the lanes and the
APB port and compares every output beat with the model's file.

File formats
------------

Stimulus files are text, one record per line, written by ``model/toysim.py``
or by a test's own generator. Blank lines and lines starting with ``#`` are
ignored.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Line
     - Meaning
   * - ``C <addr> <data>``
     - APB write of ``data`` to byte address ``addr`` (both hex), applied in
       file order before the first event
   * - ``E <slot>``
     - Starts the frames of one event, sent in slot ``slot`` (decimal,
       increasing). Slot ``k`` begins ``36 k`` cycles after the testbench's
       first slot.
   * - ``L <lane> <skew> <token> ...``
     - The frame of lane ``lane`` for the current event, starting ``skew``
       cycles after the slot begins. A token is a beat of 16 hex digits, or
       ``-`` for one idle cycle. ``tlast`` is set on a beat of type ``11``;
       a ``!`` after a beat inverts it. A lane without an ``L`` line sends
       nothing for the event.
   * - ``T <slot> <key>=<value> ...``
     - Truth of one generated particle, ignored by the chip. The toy detector
       writes ``id`` (particle number in the event, from 0), ``q``, ``pt``
       (GeV/c), ``qpt`` (c/GeV), ``phi0`` (rad from the sector centre),
       ``cot``, ``z0`` (mm) and ``eta``.
   * - ``U <slot> <id> <lane>:<index> ...``
     - The stubs of particle ``id``: each is the stub beat number ``index``
       (from 0, counting only stub beats) in the ``L`` line of lane ``lane``
       of the same event. Noise stubs are not listed.

A lane sends one token per cycle, so every beat's cycle follows from its
slot, its skew and its place in the line. If a frame would start before the
lane's previous frame has ended, it starts in the cycle after that frame's
last token. The testbench presents every beat in its cycle, because the
lanes never stall, and the model takes the same cycles as arrival cycles.

Expected and received beats use the same format, one beat per line:
``H``, ``K`` or ``R`` (header, track, trailer) and 32 hex digits.
