// Transparent ABORT and restore by pattern: cuts across loop iterations and levels, memories
// that sat the aborted pass out, delays and a full log, with the content checked each time
