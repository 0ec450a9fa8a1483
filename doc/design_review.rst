Design review
=============

The architecture was reviewed before design work against the requirements
alone, working concrete cases through it: operations that meet on the same
state, full queues, errors and resets in mid-operation, and the budgets. A
second review of the plan added the cases S1 to S6. Each finding below was
shown with its failing case, and the design carries its fix. The last column
names the test or run that covers it, or says that it is not yet covered.

========  ==========================================  ========  =======================================  =======================================
Finding   Failing case                                Severity  Fix                                      Test or run
========  ==========================================  ========  =======================================  =======================================
R1        A 43-edge layer followed by a 42-edge        Serious   Two sets of held check-node state, and   ``dec_core`` bit-exact test over every
          layer finalizes the second while the first            a write phase starts only after the      layer pair; checker assertion on
          still writes, and two write phases want               previous one ends                        overlapping write phases
          one write port
R2        Lanes with old posteriors +3 and −7 can      Serious   The v2c FIFO entry carries the old hard  ``dec_core`` directed flip case against
          have equal v2c and new message, yet only              decision beside the 7-bit message        the model's stop iteration
          one flips, and no read port is free
R3        The rebuild buffer is XORed into before it   Serious   The first passing member is written,     not built yet (stripe rebuild)
          is ever written                                       not XORed
R4        Plane buffers freed one at a time are taken  Serious   Contexts and plane buffers granted in    ``seq`` age-order test
          at once by one-plane retries, and a                   strict request age order
          three-plane read never starts
R5        Hard decisions cannot be written in natural  Minor     A 1-bit 256-lane rotator on the          end-to-end data compare in ``top_*``
          order because the shifter is busy                     hard-decision write path                 tests
R6        A round that fails early leaves its tag      Serious   The generation advances whenever a       ``ingress`` and ``seq`` late-plane tests
          live, and its late planes land in the next            round ends
          round of the context
R7        The time-out watches only the response, so   Serious   The time-out runs from the request until ``seq`` lost-plane test
          a lost plane hangs the round                          every plane and the response are in
R8        A rebuild that ends early leaves member      Serious   The buffer is kept until every member    not built yet (stripe rebuild)
          reads in flight that reach the next owner             read has returned, and a slot is freed
                                                                only when nothing is in flight
R9        A dead member die retries for ever and       Serious   A member gets two reads at most          not built yet (stripe rebuild)
          holds the only rebuild buffer
R10       Convergence needs 13 flip-free layers after  Serious   A check pass over all circulants at the  ``dec_core`` cap-1 case
          the last correction, so cap 1 never                   cap reports convergence when every
          converges                                             layer syndrome is zero
R11       Information columns two layers apart stall   Serious   Information columns at least three       code table script checks; iteration time
          the read phase by up to 78 cycles an                  layers apart, last read and first write  measured in every ``dec_core`` test
          iteration                                             fewer than 40 cycles apart
R12       555 circulants over 13 layers cannot give    Minor     Nine layers of 43 and four of 42         code table script checks
          42 to 44 a layer
S1        A refit after a soft read of a block of      Serious   The refit subtracts the log ratio of     not built yet (estimator); rule in
          zeros inverts the weak-bin LLRs, and no               decoded zeros and ones and is skipped    *Decoding and recovery specification,
          later success repairs the table                       when either total is small               Estimator*
S2        A flipped host address bit in the job table  Serious   A CRC-32C on every word of the job       ``seq`` descriptor corruption test
          sends verified data to the wrong buffer               table, history, tables and ring, and a
          with a good completion                                bad descriptor escalates by slot
S3        The check pass rotates by the shift          Serious   A schedule ROM field with the shift      ``dec_core`` cap-limited cases against
          relative to the previous layer, which is              relative to the column's last layer,     the model
          wrong when nothing was written back                   used in the check pass
S4        Layer 12 and the next layer 0 have the same  Serious   The held state set is chosen by a bit    ``dec_core`` bit-exact test across
          parity and share one held state set                   that toggles every layer                 iteration boundaries
S5        Plane buffers freed after mapping are        Serious   A soft round keeps its buffers until its rule in *Decoding and recovery
          refilled by another job before the refit              refit ends or its decode or check fails  specification, Buffer and bank
          reads them                                                                                     ownership*; soft steps not built yet
S6        A data-path error halfway through a          Serious   The failing word index is kept and the   not built yet (stripe rebuild)
          member's XOR makes its retry cancel the               retry resumes there
          words already combined
========  ==========================================  ========  =======================================  =======================================
