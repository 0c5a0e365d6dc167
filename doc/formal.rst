Formal proofs
=============

We prove the parts of the slice that simulation covers least evenly: the ECC of the filter words,
the sharer encoding of the large build, and the commit decision of the filter pipeline. Each proof
is run by SymbiYosys on a harness around one unit, at the sizes named below, and ``make formal``
runs them all.

How the proofs are built
------------------------

- Every proof is ``dv/formal/<name>.sby``, with its harness in ``dv/formal/<name>_fv.sv`` (module
  ``wf_<name>_fv``). ``make formal`` runs each one as ``sby -f -d build/formal/<name>``,
  ``FORMAL_JOBS`` at a time (4 by default), prints one line per proof with its mode and result and
  a final count, and fails unless every status file reads PASS.
- The RTL is read with ``read_slang -D FORMAL -U SYNTHESIS``. ``FORMAL`` turns the assertion macros
  of ``rtl/wf_assert.svh`` into immediate assertions of one expression, and the slang front end
  defines ``SYNTHESIS`` by itself, so it is undefined again to keep the signals that the
  assertions read.
- A module without a clock writes its properties with ``WF_ASSERT_COMB`` and
  ``WF_ASSERT_COMB_IMPLIES``. In simulation these are deferred immediate assertions that run in
  every test, and under ``FORMAL`` they are the assertions that the proof reads, so a property of
  the unit is the same text in both.
- Assertions of a unit that use ``|=>`` or ``##`` are kept out of the ``FORMAL`` read.
- Mode ``prove`` is a complete proof. A proof that can only be bounded says ``bmc`` with its depth
  and the reason below. An undecided proof fails the target.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Module
     - Properties
     - Mode
     - Sizes and bound
   * - ``secded``
     - ``wf_secded_enc``, ``wf_secded_dec``
     - a clean word decodes unchanged with a zero syndrome and no flag; every single-bit error,
       in a data or a check bit, is corrected to the written data and flagged corrected; every
       double-bit error is flagged uncorrectable and not corrected
     - prove, abc pdr
     - word widths 22, 28, 29, 32, 33 and 37, the tag, state and parity words of both builds
   * - ``sharer_codec``
     - ``wf_sharer_codec``
     - after any sequence of adds, removes and encodes from a mask, the expanded field contains
       every agent added or encoded and not removed since
     - prove, k-induction of depth 2 (smtbmc, yices)
     - large build (64 agents, four pointers, 16-bit coarse vector)
   * - ``sf_decide``
     - ``wf_sf_decide`` with ``wf_plru`` and ``wf_sharer_codec``
     - see the list below
     - prove, abc pdr
     - small build (8 ways, 16 agents)

The ``sf_decide`` proof covers every assertion of ``wf_sf_decide`` and of the PLRU and codec
instances inside it, on any row that the filter can hold and any op:

- a commit that grants E or M writes an EM entry owned by the requester with no sharer, and its
  invalidation mask and forward together cover every other holder of the current entry that has
  not failed (``ExclusiveGrantAlone``, ``ExclusiveGrantSnoopsHolders``);
- a PUTX from an agent that is not the owner completes with WB_STALE and writes back exactly the
  current entry, if it writes at all (``StalePutxKeepsEntry``);
- a request that misses in a set in broadcast mode does not commit, and goes to recovery unless it
  waits on a victim (``BroadcastMissRecovers``);
- an allocation never evicts or reuses a way that is held or was committed just before, and a
  victim is always an eligible way (``AllocationSkipsExcluded``, ``VictimEligible``);
- the lost-line count never leaves its maximum and moves by at most one
  (``CountStaysAtMax``, ``CountStepsByOne``);
- an owner is never written into its own sharer field, a forward never goes to the requester, an
  entry is written only by a commit, and the PLRU bits and count change only on a commit.

The rows the harness allows are those the pipeline hands to the decision: a way hits exactly when
its tag word is valid, not LOST and equal to the op's tag, no two ways hit, no EM or O entry
lists its owner as a sharer, and a rebuilt entry is never UNKNOWN. Everything else (held ways,
failed agents, lost-line count, PLRU bits, races and tracker availability) is free.

An allocation may take an invalid way that was committed in the cycle before, because that
commit was a PUTX or a recovery that invalidated the way and no tracker holds it. The property
is stated for ways that carry a line.

The ``sharer_codec`` harness keeps the field and an exact set of holders in two registers and
applies one free step each cycle: add an agent, remove an agent, encode a free mask (as a rebuild
does) or hold. The property holds in every state where the set is covered by the field, so
induction closes after one step. Removes are included although the commit decision never removes
a sharer today.

In the ``secded`` and ``sharer_codec`` proofs only the harness properties are proved. The unit's
own assertions run in every simulation and are removed from these two proofs with ``chformal``,
because the decoder's re-encoding doubles the XOR logic of the ECC proof and the codec's second
decode of every field slows the induction of the codec proof past a few minutes. The codec
assertions of the small build are proved within ``sf_decide``.
