// Start scenarios and run steps of the scripted-start formal harness.
package mkl1_formal_pkg;

  // Scripted run that ends in the proof's start state
  typedef enum logic [1:0] {
    StartEviction,  // line A dirty and about to be evicted from set 0
    StartStream,    // thread 0's load stream trained and its prefetcher on
    StartSide       // line A in M and a load miss to line B open, write-half queue cut
  } start_e;

  typedef enum logic [2:0] {
    RunEnable,
    RunStore,
    RunWaitDirty,
    RunLoad,
    RunWaitFill,
    RunWaitRequest,
    RunTrain,
    RunDone
  } run_e;

endpackage
