// Shared state of the macro models

package pb_macro_sim_pkg;

  // Backdoor requests, each served by the model whose path matches
  typedef enum int {
    REQUEST_FLIP,
    REQUEST_STICK,
    REQUEST_UNSTICK
  } request_kind_e;

  typedef struct {
    string         path;
    request_kind_e kind;
    int            word;
    int            bit_index;
    bit            value;
  } request_t;

  request_t requests[$];
  int request_count;

  // Every model instance, in elaboration order
  string instance_kind[$];
  string instance_path[$];

  // Note a model instance
  function automatic void register_instance(string kind, string path);
    instance_kind.push_back(kind);
    instance_path.push_back(path);
  endfunction

  // Count instances of one kind below a hierarchy prefix
  function automatic int count_instances(string kind, string prefix);
    int count;
    count = 0;
    foreach (instance_kind[i]) begin
      if (instance_kind[i] == kind && instance_path[i].substr(0, prefix.len() - 1) == prefix) begin
        count++;
      end
    end
    return count;
  endfunction

  // Queue a request for the model at path (a macro instance). The model applies
  // it later in the same time step, so let time advance before the next access.
  function automatic void post_request(string path, request_kind_e kind, int word, int bit_index,
                                       bit value);
    request_t request;
    request.path = path;
    request.kind = kind;
    request.word = word;
    request.bit_index = bit_index;
    request.value = value;
    requests.push_back(request);
    request_count++;
  endfunction

  // Read the fill seed from +pb_ram_seed=N
  function automatic bit fill_seed(output longint unsigned seed);
    longint unsigned value;
    if ($value$plusargs("pb_ram_seed=%d", value)) begin
      seed = value;
      return 1'b1;
    end
    seed = 0;
    return 1'b0;
  endfunction

  // Mix the seed with the instance path so that each macro gets its own words
  function automatic longint unsigned instance_seed(longint unsigned seed, string path);
    longint unsigned hash;
    hash = 64'hcbf2_9ce4_8422_2325 ^ seed;
    for (int i = 0; i < path.len(); i++) begin
      hash = (hash ^ longint'(path.getc(i))) * 64'h0000_0100_0000_01b3;
    end
    return (hash == 0) ? 64'h9e37_79b9_7f4a_7c15 : hash;
  endfunction

  // Step a xorshift64 generator
  function automatic longint unsigned next_random(inout longint unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

endpackage
