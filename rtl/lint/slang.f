# Options of the second lint front end. Each warning that is switched off
# here carries its reason.
