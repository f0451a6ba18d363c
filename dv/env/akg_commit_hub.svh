// Commit record listeners

// A checker that follows the tag pipe's commits beside the replacement model
virtual class akg_commit_listener;
  pure virtual function void commit(akg_commit_rec r);

  virtual function void reset();
  endfunction
endclass

class akg_commit_hub;
  static akg_commit_listener listeners[$];

  static function void subscribe(akg_commit_listener listener);
    listeners.push_back(listener);
  endfunction

  static function void publish(akg_commit_rec r);
    foreach (listeners[i]) listeners[i].commit(r);
  endfunction

  static function void publish_reset();
    foreach (listeners[i]) listeners[i].reset();
  endfunction
endclass
