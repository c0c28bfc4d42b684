// Measured window of the activity counters
package sae_activity_pkg;

  bit window;

endpackage
