// Open readings of an instrument's level deltas

// Every count of covered orders still resting at one level that the deltas so
// far allow, one byte per class of the level's covered-order list. Classes
// added after the set was built rest in full.
class ldw_resting_set;
  int    known;
  bit    vectors  [bit [511:0]];
  string signature;

  // One vector that bounds every state, once the exact states grew too many
  bit    widened;

  function void seal();
    signature = $sformatf("%0d%s", known, widened ? "w" : "");
    foreach (vectors[v]) signature = {signature, $sformatf(":%h", v)};
  endfunction
endclass

// One way to read the deltas that are still open: each one is either the
// waiting message's own delta or a removal of covered orders
class ldw_delta_reading;
  bit             own          [$];
  bit             among        [$];
  ldw_resting_set after        [$];
  int             position;
  bit             in_message;
  bit             taken[bit         [40:0]];
  bit             met[bit           [40:0]];
  ldw_delta       published[bit     [40:0]];
  ldw_resting_set resting[bit       [40:0]];

  function ldw_delta_reading copy();
    ldw_delta_reading c = new();
    c.own        = own;
    c.among      = among;
    c.after      = after;
    c.position   = position;
    c.in_message = in_message;
    c.taken      = taken;
    c.met        = met;
    c.published  = published;
    c.resting    = resting;
    return c;
  endfunction

  function int own_count();
    int n = 0;
    foreach (own[i]) n += int'(own[i]);
    return n;
  endfunction
endclass

class ldw_reading_set;
  int               instrument;
  ldw_delta         deltas     [$];
  ldw_delta_reading readings   [$];
endclass
