package pmap_regfile_model_pkg;

  typedef struct {
    string       path;
    int unsigned depth;
    int unsigned width;
  } instance_t;

  instance_t instances[$];

  function automatic void register_instance(input string path, input int unsigned depth,
                                            input int unsigned width);
    instance_t entry;
    entry.path  = path;
    entry.depth = depth;
    entry.width = width;
    instances.push_back(entry);
  endfunction

endpackage
