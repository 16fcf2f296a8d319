Repair chain and fuse controller
================================

The repair registers of all repairable memories are linked by one serial
chain, and the fuse controller (``cmb_fuse_ctrl``) is the only unit that
drives it. It decodes fuse images into the chain at power-up, and at BURN it
reads the repair registers back through the chain to form the new image. The
image format, the decode and delta rules and what the host sees are in the
interface specification (doc/interface.rst, "Repair registers and fuses");
this chapter explains how the hardware does it.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``cmb_chain_seg``
     - one chain segment beside each repairable collar, in ``cmb_group``
   * - ``cmb_fuse_ctrl``
     - the load and burn sequences, the eFuse port, the marker search,
       header and check word, and the image word buffer
   * - ``cmb_fuse_walk``
     - the walk over memories, spares and field bits, with the chain shift
       and the per-spare flags used by the burn
   * - ``cmb_fuse_pkg``
     - the walk modes (``walk_mode_e``), which the controller sets and the
       walk follows

Chain
-----

Each repairable collar has a segment of its type's size. A spare takes
``2 + w`` bits, w being its address width: bit 0 is the enable, bit 1 the
retired bit and bits 2 and up the address, least significant bit first. The
spare rows come first and then the spare columns. A spad segment is
2 x 12 + 2 x 10 = 44 bits, and the chip's chain is 5,648 bits long.

.. list-table:: Segment lengths
   :header-rows: 1

   * - type
     - segment bits
   * - spad
     - 44
   * - cache
     - 64
   * - buf, fifo
     - 31
   * - ta
     - 24
   * - tb
     - 19
   * - tc
     - 12

Bits move from higher memory numbers towards lower ones. The controller's
``si`` enters the last repairable collar of the last group, and ``so`` leaves
the first repairable collar of group 0 from bit 0 of its segment. So the bits
leave the chain in the same order as the image lists them (memory 0 first,
spare fields bit 0 first), and bits shifted in arrive in that order too.

The chain has three commands on ``cmb_chain_if``. Shift moves every bit one
place. Capture copies each repair register into its segment. Update hands each
segment to its repair register as ``chain_value`` with a ``chain_update``
pulse, and the register merges it: a spare whose enable or retired bit is set
in the segment is loaded whole and the others keep their value.

Each group registers the commands and ``si`` at its input, because the chain
crosses the floorplan, and ``so`` is registered again in the controller. A
shift therefore shows its effect on the controller's view of ``so`` three
cycles after the command, and the controller issues at most one chain command
every four cycles. This is slow but far off any test path: the chip's chain
takes about 23,000 cycles (54 us) to walk once.

Walk
----

``cmb_fuse_walk`` visits every memory in memory-number order, skipping those
without spares in one cycle. At a repairable memory it first handles the
presence bit and then, spare by spare, the ``2 + w`` field bits. Each field bit
is one step, in which the walker may read one image bit from the controller,
emit one image bit to it, and shift the chain once. The image's two action
bits line up with the segment's enable and retired bits, and a load's address
bits with the segment's address bits, so one step handles both. The walk has
six modes:

.. list-table::
   :header-rows: 1

   * - mode
     - image
     - chain
     - used for
   * - load
     - read
     - shift in the decoded spare values
     - power-up load
   * - check
     - read
     - none
     - the search after a burn
   * - init
     - none
     - rotate, note per spare whether it is enabled or retired
     - start of a burn
   * - match
     - read
     - rotate, compare each spare the image touches with its present value
     - decode of the existing images during a burn
   * - size
     - count
     - none
     - the image length
   * - encode
     - write
     - rotate, take the load addresses from ``so``
     - programming

A rotation feeds ``so`` back into ``si`` for one full walk, which leaves the
chain as it was. The burn keeps three flags per spare (528 each on the chip):
``retired`` from the init pass, ``need`` (the spare needs an action) and a
working copy of ``need`` for the image being decoded. The copy is written
back only when the image's check word matches, because the check word comes
last. The flags rotate with the walk, so the current spare's flags are always
at position 0 and a memory's presence bit is the OR of the first R + C
``need`` flags.

In the match mode, a spare that an image loads or retires gets ``need`` set
when its present value is enabled or retired and does not match the action
(a load matches an enabled, not retired spare at the same address; a retire
matches a retired spare). ``need`` starts as "enabled or retired" in the
init pass. A spare with ``need`` set gets retire in the image when it is
retired, and load otherwise.

When an image turns out invalid in the middle of a match walk, the walker
reads no further image bits but finishes the rotation, so that the chain and
the flags stay aligned. In the load and check modes it stops at once.

Controller
----------

The controller holds the marker search, the header and check word, a 32-bit
word buffer and the eFuse port. A read takes three cycles (strobe, two cycles
of latency, capture). The search reads each word once, and every word it
reads also updates the highest word seen with a programmed bit, from which
the next free word comes.

In a burn, the size walk counts the image bits first, so that a burn that does
not fit is refused before any pulse. The encode walk then fills the word
buffer. Each time the buffer is full (and for the marker, header, the last
payload word and the check word), the walk waits while the controller pulses
the word's 1 bits in ascending order, one at a time with one idle cycle
between them, and reads the word back. The check word is accumulated from the
words as they are formed.

Timing figures
--------------

The figures below are computed from the design, not measured. A load of an
empty array takes 256 reads, about a thousand cycles. Each valid image adds a
walk of the chain (about 23,000 cycles on the chip, about 250 on ``tb_one``).
A burn walks the chain for init, once per existing image, for size (without
shifts) and for encode, and then searches again, and its pulses add
``FUSE_PULSE + 2`` cycles per programmed bit and 32 cycles of bit scan and a
read per word.

Measured
--------

Synthesis of the controller alone at chip size is in syn/README.rst. It meets
the clock with about 400 ps to spare. On ``tb_one`` the directed fuse tests see the power-up load of an
empty array take 1,285 cycles (``top_one_registers``).
